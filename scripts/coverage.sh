#!/usr/bin/env bash
# Line, branch and cover point coverage of rtl/ over a subset of the top-level suites.
set -u
cd "$(dirname "$0")/.."
build_dir=${1:-build}
jobs=${2:-2}
build=$(realpath -m "$build_dir")
out="$build/coverage"
exclusions=dv/coverage/exclusions.txt
target=90

# Top-level suites of the default build, and the layout top for its own file
suites="test-top test-top-model test-diag test-diag-garbage test-repair-chain test-repair-retest
  test-repair-reset test-fuse-load test-fuse-load-word test-fuse-program test-fuse-cut test-fuse-cut-sweep
  test-rom test-chain-serial test-chain-fuse test-chain-reset test-retest-abort test-trans
  test-trans-abort test-trans-abort-groups test-trans-reset"
pnr_suites="test-pnr"

passed=0
failed=0
result() {
  echo "$1 $2"
  if [ "$1" = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
}

for tool in verilator verilator_coverage python3 make; do
  command -v "$tool" >/dev/null 2>&1 || { echo "FAIL tool missing: $tool"; echo "0 passed, 3 failed"; exit 1; }
done

# SUITE RUNS
# The models of these suites carry coverage counters in every build, and each
# run leaves its counts in test/coverage/<suite> with the name of its binary.
# The counts of an earlier run are taken when they are newer than the binary
# after make has brought it up to date. The other suites run here.
rm -rf "$out"
mkdir -p "$out"
stale=()
for suite in $suites $pnr_suites; do
  marker="$build/test/coverage/$suite/binary"
  binary=$(cat "$marker" 2>/dev/null)
  if [ -n "$binary" ] && make --no-print-directory BUILD_DIR="$build_dir" "$binary" >> "$out/build.log" 2>&1 \
    && [ "$marker" -nt "$binary" ]; then
    echo "suite $suite: counts of the last run"
  else
    stale+=("$suite")
  fi
done
if [ "${#stale[@]}" -gt 0 ]; then
  make --no-print-directory -k -j "$jobs" BUILD_DIR="$build_dir" "${stale[@]}" 2>&1 \
    | grep -E '^test-' | sed 's/^/suite /'
fi

# MERGE
shopt -s nullglob
dat=()
for suite in $suites $pnr_suites; do
  counts=("$build/test/coverage/$suite"/*.dat)
  [ "${#counts[@]}" -gt 0 ] || result FAIL "no coverage counts from $suite"
  dat+=("${counts[@]}")
done
if [ "${#dat[@]}" -eq 0 ]; then
  echo "FAIL no coverage data written"
  echo "0 passed, 3 failed"
  exit 1
fi
verilator_coverage -write "$out/merged.dat" "${dat[@]}"

# Points of rtl/ only, less the excluded lines. A point counts once over all
# instances of its module, and it is hit when any instance hit it. Verilator
# line points are statement blocks and case items, and its branch points are
# the arms of if and ?: decisions.
python3 - "$out/merged.dat" "$exclusions" "$out" <<'EOF'
import collections, glob, re, sys
merged, exclusions, out = sys.argv[1:]
drop = collections.defaultdict(set)
for raw in open(exclusions):
    if raw.startswith('#') or not raw.strip():
        continue
    pattern, rest = raw.split('|', 1)
    text, reason = (field.strip() for field in rest.rsplit('|', 1))
    found = False
    for path in glob.glob(pattern.strip()):
        lines = [line.strip() for line in open(path)]
        for first, line in enumerate(lines, 1):
            if line != text:
                continue
            found = True
            last = first
            end = {'`ifndef': '`endif', 'function': 'endfunction'}.get(text.split()[0])
            if end:
                last = next(n for n in range(first, len(lines) + 1) if lines[n - 1].startswith(end))
            drop[path].update(range(first, last + 1))
    if not found or not reason:
        sys.exit(f'exclusion without a match or a reason: {raw.strip()}')
points = collections.defaultdict(int)
for record in open(merged):
    fields = dict(re.findall('\x01([^\x02]+)\x02([^\x01\']*)', record))
    if fields.get('f', '').startswith('rtl/') and fields['t'] in ('line', 'branch'):
        if int(fields['l']) not in drop[fields['f']]:
            key = (fields['t'], fields['f'], int(fields['l']), fields['n'], fields['o'])
            points[key] = max(points[key], int(record.rsplit(' ', 1)[1]))
files = collections.defaultdict(lambda: [0, 0, 0, 0])
with open(f'{out}/missed.txt', 'w') as missed:
    for (kind, path, line, _, what), count in sorted(points.items()):
        column = 0 if kind == 'line' else 2
        files[path][column] += count > 0
        files[path][column + 1] += 1
        if not count:
            missed.write(f'{path}:{line} {kind} {what}\n')
with open(f'{out}/files.txt', 'w') as table:
    for path, (lh, lf, bh, bf) in sorted(files.items(), key=lambda item: item[1][0] / max(item[1][1], 1)):
        table.write(f'{100 * lh / max(lf, 1):6.1f} % lines {100 * bh / max(bf, 1):6.1f} % branches  {path}\n')
totals = [sum(row[i] for row in files.values()) for i in range(4)]
print('line {} {}\nbranch {} {}'.format(*totals), file=open(f'{out}/totals.txt', 'w'))
EOF
[ $? -eq 0 ] || { echo "FAIL exclusions"; echo "0 passed, 3 failed"; exit 1; }

# TARGETS
while read -r kind hit found; do
  verdict=$(awk -v h="$hit" -v f="$found" -v t=$target 'BEGIN { print (f > 0 && 100 * h >= t * f) ? "PASS" : "FAIL" }')
  result "$verdict" "$kind coverage of rtl/: $hit of $found points ($(awk -v h="$hit" -v f="$found" \
    'BEGIN { printf "%.1f", f ? 100 * h / f : 0 }') %, target $target %)"
done < "$out/totals.txt"
echo "lowest files (all in $out/files.txt, missed points in $out/missed.txt):"
head -n 6 "$out/files.txt"

# COVER POINTS
# The test plan names its cover points as bullets ``name`` in the section
# "Cover points", down to the next heading of the same level. Each is the label
# of a cover property in dv/coverage. A bullet of another form fails.
grep -a $'\x01t\x02user\x01' "$out/merged.dat" | sed -E $'s/.*\x01o\x02([^\x01]*)\x01.* ([0-9]+)$/\\1 \\2/' \
  | awk '{ s[$1] += $2 } END { for (n in s) print n, s[n] }' | sort > "$out/covers.txt"
listing=$(awk '
  /^[=~^-]+$/ && title != "" {
    if (on && substr($0, 1, 1) == level) on = 0
    if (title == "Cover points") { on = 1; level = substr($0, 1, 1) }
    title = ""
    next
  }
  { title = $0 }
  on && /^[[:space:]]*[-*+][[:space:]]/ {
    if ($0 ~ /^\* ``[A-Za-z_][A-Za-z0-9_]*``(: .*)?$/) {
      match($0, /``[A-Za-z0-9_]+``/)
      print "point", substr($0, RSTART + 2, RLENGTH - 4)
    } else print "unparsed", $0
  }' doc/verification.rst)
plan=$(echo "$listing" | sed -n 's/^point //p')
while IFS= read -r bullet; do
  result FAIL "cover points: bullet not of the form * \`\`name\`\`: $bullet"
done < <(echo "$listing" | sed -n 's/^unparsed //p')
if [ -z "$plan" ]; then
  echo "cover properties in the run (none is in the test plan):"
  sed 's/^/  /' "$out/covers.txt"
  result FAIL "cover points: doc/verification.rst lists none under a Cover points heading"
else
  missed=0
  for name in $plan; do
    count=$(awk -v n="$name" '$1 == n { print $2 }' "$out/covers.txt")
    if [ "${count:-0}" -gt 0 ]; then
      echo "  hit    $name ($count)"
    else
      echo "  missed $name"
      missed=$((missed + 1))
    fi
  done
  total=$(echo "$plan" | wc -w)
  if [ $missed -eq 0 ]; then
    result PASS "cover points: $total of $total hit"
  else
    result FAIL "cover points: $((total - missed)) of $total hit"
  fi
fi

echo "coverage run: $SECONDS s"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
