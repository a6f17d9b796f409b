#!/usr/bin/env bash
# =============================================================================
# heavy.sh : run a command in one of a few shared large-build slots
# =============================================================================
# Usage: heavy.sh DIR SLOTS COMMAND...
# The slot is a lock on DIR/slotN.lock, held by the command and its children
# until they end.
set -u
dir=$1
slots=$2
shift 2
mkdir -p "$dir"
while :; do
  for slot in $(seq 1 "$slots"); do
    exec 9> "$dir/slot$slot.lock"
    if flock -n 9; then
      "$@"
      exit $?
    fi
    exec 9>&-
  done
  sleep 2
done
