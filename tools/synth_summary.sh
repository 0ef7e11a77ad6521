#!/usr/bin/env bash
set -u
log="$1"
by_instance="$2"
size=$(grep -o 'FLOW-040\] [0-9]* cells, [0-9]* of them registers, area [0-9.]*' "$log")
slack=$(grep -o 'the clock of [0-9]* ps is [a-z]* [a-z ]*[0-9-]* ps[a-z ]*' "$log")
path=$(grep -o 'the latest path runs from [^;]*' "$log")
if [ -z "$size" ] || [ -z "$slack" ] || [ -z "$path" ]; then
  echo "synthesis log lacks its size, slack or path line: $log" >&2
  exit 1
fi

# Worst slack by instance of the top, timed with ideal clocks and wires by
# fan-out, so it can differ from the estimate of the layout above.
if [ ! -s "$by_instance" ]; then
  echo "synthesis wrote no slack by instance: $by_instance" >&2
  exit 1
fi
if grep -v -q '^instance [^ ]* *worst slack *-\?[0-9.]* ps at ' "$by_instance"; then
  echo "unparsed line in $by_instance" >&2
  exit 1
fi

echo "$size"
echo "$slack"
echo "$path"
sort -k5,5g "$by_instance"
case "$slack" in
  *" met "*) exit 0 ;;
  *) echo "clock not met" >&2; exit 1 ;;
esac
