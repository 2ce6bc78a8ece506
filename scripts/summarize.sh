#!/usr/bin/env bash
# summarize.sh [-k KNOWN_FAILURES] OUTPUT...
set -u
known_file=
if [ "${1:-}" = -k ]; then
  known_file=$2
  shift 2
fi

# KNOWN FAILURES
# One "suite case reason" line each. A listed case is counted as failed but does not set
# the exit status. A listed case of a suite read here that does not fail is a failure.
declare -A known=()
passed=0
failed=0
unexcused=0
excused=0
if [ -n "$known_file" ]; then
  while read -r suite case_name _; do
    if [ -z "$case_name" ]; then
      echo "FAIL known failure entry without a case: $suite"
      failed=$((failed + 1))
      unexcused=$((unexcused + 1))
    else
      known["$suite $case_name"]=listed
    fi
  done < <(grep -vE '^[[:space:]]*(#|$)' "$known_file")
fi

# JUDGE
# Prints "passed failed reason" for one output, with an empty reason for a clean end: the
# closing line of scripts/run_limited.sh, exit status 0 unless a case failed, and exactly
# one count line with at least one case, followed only by Verilator's end of simulation,
# make's report of the failed recipe and the closing line. Any other end counts as one
# failure. An assertion stop of a testbench exits with 1 after "%Error: ... Verilog $stop".
judge() {
  awk '
    /^[0-9]+ passed, [0-9]+ failed$/ { counts++; passed = $1; failed = $3; after = 0; last = $0; next }
    /^BUILD FAILED/ { build = 1 }
    /^FAIL / { fail_lines++ }
    /^%Error: .*Verilog \$stop$/ { stop = 1 }
    counts { tail[++after] = $0 }
    { last = $0 }
    END {
      status = -1
      if (last ~ /^exit status [0-9]+$/) {
        status = substr(last, 13) + 0
      } else if (last ~ /^exit status [0-9]+ \(signal [A-Z0-9+-]+\)$/) {
        split(last, word, /[ ()]+/)
        signal = word[5]
      }
      if (NR == 0) reason = "no output"
      else if (build) reason = "build failed"
      else if (last ~ /^wall-clock time-out after [0-9]+ s$/) reason = last
      else if (signal != "") reason = "killed by signal " signal
      else if (status < 0) reason = "no exit status"
      else if (stop && status == 1) reason = "assertion stop"
      else if (!counts) reason = "no count line, exit status " status
      else if (counts > 1) reason = counts " count lines"
      else if (passed + failed == 0) reason = "no case run"
      else if (!failed && status) reason = "exit status " status " with no failed case"
      else if (!failed && fail_lines) reason = "FAIL line with no failed case"
      else {
        for (i = 1; i < after; i++) {
          if (tail[i] ~ /^- [^ ]+:[0-9]+: Verilog \$finish$/ || tail[i] ~ /^- S i m u l a t i o n   R e p o r t: / \
              || tail[i] ~ /^- Verilator: /) continue
          if (failed && tail[i] ~ /^make(\[[0-9]+\])?: \*\*\* \[.*\] Error [0-9]+$/) continue
          reason = "output after the count line"
          break
        }
      }
      if (reason != "") { passed = 0; failed = 1 }
      printf "%d %d %s\n", passed, failed, reason
    }' "$1"
}

# OUTPUTS
declare -A clean=()
for out in "$@"; do
  name=$(basename "$out")
  name=${name%.*}
  if [ -f "$out" ]; then
    read -r p f reason < <(judge "$out")
  else
    p=0 f=1 reason="no output file"
  fi
  passed=$((passed + p))
  failed=$((failed + f))
  if [ -n "$reason" ]; then
    echo "$name: FAIL, $reason"
    unexcused=$((unexcused + 1))
    continue
  fi
  clean[$name]=$out
  echo "$name: $p passed, $f failed"
  listed=0
  unlisted=0
  reported=0
  while IFS= read -r line; do
    reported=$((reported + 1))
    echo "$line"
    read -r _ case_name _ <<< "$line"
    if [ -n "${known["$name $case_name"]:-}" ]; then
      echo "known failure: $name $case_name"
      known["$name $case_name"]=seen
      listed=$((listed + 1))
    else
      unlisted=$((unlisted + 1))
    fi
  done < <(grep -E '^FAIL ' "$out")
  [ "$f" -le "$reported" ] || echo "$name: $((f - reported)) failures without a FAIL line"
  # A case may print more than one FAIL line, so one unlisted line is enough to fail
  open=$((f - listed))
  [ "$open" -ge 0 ] || open=0
  [ "$unlisted" -eq 0 ] || [ "$open" -ge 1 ] || open=1
  unexcused=$((unexcused + open))
  excused=$((excused + f - open))
done

# Listed cases of the suites read here that did not fail
for entry in "${!known[@]}"; do
  [ "${known[$entry]}" = listed ] || continue
  suite=${entry%% *}
  case_name=${entry#* }
  [ -n "${clean[$suite]:-}" ] || continue
  if grep -qE "^PASS $case_name( |\$)" "${clean[$suite]}"; then
    echo "FAIL known failure $suite $case_name passes"
  else
    echo "FAIL known failure $suite $case_name is not in the output"
  fi
  failed=$((failed + 1))
  unexcused=$((unexcused + 1))
done

[ "$excused" -eq 0 ] || echo "known failures: $excused"
echo "$passed passed, $failed failed"
[ "$unexcused" -eq 0 ]
