#!/usr/bin/env bash
set -u
log="$1"
size=$(grep -o 'FLOW-040\] [0-9]* cells, [0-9]* of them registers, area [0-9.]*' "$log")
slack=$(grep -o 'the clock of [0-9]* ps is [a-z]* [a-z ]*[0-9-]* ps[a-z ]*' "$log")
path=$(grep -o 'the latest path runs from [^;]*' "$log")
if [ -z "$size" ] || [ -z "$slack" ] || [ -z "$path" ]; then
  echo "synthesis log lacks its size, slack or path line: $log" >&2
  exit 1
fi
echo "$size"
echo "$slack"
echo "$path"
case "$slack" in
  *" met "*) exit 0 ;;
  *) echo "clock not met" >&2; exit 1 ;;
esac
