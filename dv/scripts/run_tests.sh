#!/usr/bin/env bash
# Run every test target given on the command line, several at once, and print one line each
# and the summary. A test listed in dv/tests/known_issues.txt may fail without failing the run.
set -u
out=${BUILD:-build}/tests
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"

# CPU time of each target, its build of a unit testbench included, goes to NAME.time as
# seconds of wall, user and system time, when GNU time is installed
timer=()
[ -x /usr/bin/time ] && timer=(/usr/bin/time -q -f '%e %U %S')

for t in "$@"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  rm -f "$out/$t.time"
  ( if "${timer[@]}" ${timer:+-o "$out/$t.time"} make --no-print-directory -s "$t" > "$out/$t.out" 2>&1
    then echo pass; else echo fail; fi > "$out/$t.result" ) &
done
wait

pass=0; fail=0; known=0
for t in "$@"; do
  if [ "$(cat "$out/$t.result" 2>/dev/null)" = pass ]; then
    pass=$((pass + 1)); echo "PASS  $t"; grep -h '^latency_\|^blocking_\|^timestamp_\|^frer_\|^cbs_' "$out/$t.out"
  elif dv/scripts/known_issue.sh "$t"; then
    known=$((known + 1)); echo "KNOWN $t (listed known issue)"; tail -3 "$out/$t.out"
  else
    fail=$((fail + 1)); echo "FAIL  $t"; tail -15 "$out/$t.out"
  fi
done

# CPU time per test, longest first, and the sum
if [ ${#timer[@]} -gt 0 ]; then
  for t in "$@"; do
    [ -s "$out/$t.time" ] && awk -v t="$t" 'END { printf "%-28s %8.1f s CPU %8.1f s wall\n", t, $2 + $3, $1 }' "$out/$t.time"
  done | sort -k2 -rn > "$out/cpu_time.txt"
  awk '{ cpu += $2 } END { printf "CPU time of the tests: %.1f min\n", cpu / 60 }' "$out/cpu_time.txt"
fi

echo "$pass passed, $((fail + known)) failed"
[ $known -eq 0 ] || echo "$known of the failures are listed known issues"
[ $fail -eq 0 ]
