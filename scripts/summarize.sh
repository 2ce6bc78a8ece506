#!/usr/bin/env bash
# Sums the closing count lines of every suite output given on the command line.
# A suite whose output has no closing line counts as one failure. Failing cases
# named in dv/known_failures.txt are reported but do not set the exit status.
set -u
known_file="$(dirname "$0")/../dv/known_failures.txt"
passed=0
failed=0
unknown=0
for out in "$@"; do
  name=$(basename "$out" .out)
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$out" | tail -n 1)
  if [ -z "$line" ]; then
    echo "FAIL $name: no closing count line"
    failed=$((failed + 1))
    unknown=$((unknown + 1))
    continue
  fi
  p=$(echo "$line" | sed -E 's/^([0-9]+) passed.*/\1/')
  f=$(echo "$line" | sed -E 's/^[0-9]+ passed, ([0-9]+) failed.*/\1/')
  passed=$((passed + p))
  failed=$((failed + f))
  echo "$name: $line"
  while read -r case_name; do
    if [ -f "$known_file" ] && grep -qxF "$case_name" <(grep -v '^#' "$known_file" | cut -d' ' -f1); then
      echo "  known failure: $case_name"
    else
      echo "  FAIL $case_name"
      unknown=$((unknown + 1))
    fi
  done < <(grep -E '^FAIL ' "$out" | awk '{print $2}')
  reported=$(grep -cE '^FAIL ' "$out")
  if [ "$f" -gt "$reported" ]; then
    echo "  $((f - reported)) failures without a FAIL line"
    unknown=$((unknown + f - reported))
  fi
done
echo "$passed passed, $failed failed"
[ "$unknown" -eq 0 ]
