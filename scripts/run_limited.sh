#!/usr/bin/env bash
# run_limited.sh LIMIT LOG COMMAND...
set -u
limit=$1
log=$2
shift 2
start=$SECONDS

# timeout gives the command a process group of its own and stops the whole group. An
# interrupted make would not reach that group, so the signal is passed on.
timeout --kill-after=30 "$limit" "$@" < /dev/null >> "$log" 2>&1 &
child=$!
trap 'kill -TERM "$child" 2>/dev/null; wait "$child"; echo "stopped by a signal" >> "$log"; exit 1' INT TERM HUP
wait "$child" 2> /dev/null
status=$?
trap - INT TERM HUP

# CLOSING LINE
# scripts/summarize.sh judges the log from this line and the count line above it, so the
# script itself returns 0 once the log is closed. timeout exits with 124, or with 137 when
# the command outlived the TERM.
if { [ $status -eq 124 ] || [ $status -eq 137 ]; } && [ $((SECONDS - start)) -ge "$limit" ]; then
  echo "wall-clock time-out after $limit s" >> "$log"
elif [ $status -gt 128 ]; then
  echo "exit status $status (signal $(kill -l $((status - 128))))" >> "$log"
else
  echo "exit status $status" >> "$log"
fi
exit 0
