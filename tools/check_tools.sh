#!/usr/bin/env bash
set -u
status=0
for tool in gatesyn poppy eqcheck laypnr; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "missing tool: $tool" >&2
    status=1
  fi
done
exit "$status"
