#!/bin/bash
# Runs a command in one of the layout slots of a folder, waiting for a free
# one, so that at most two layouts run at once however many makes start them
dir=$1
shift
mkdir -p "$dir"
while true; do
  for slot in 1 2; do
    flock -n -E 75 "$dir/slot$slot.lock" "$@"
    status=$?
    if [ $status -ne 75 ]; then
      exit $status
    fi
  done
  sleep 20
done
