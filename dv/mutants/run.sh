#!/usr/bin/env bash
# Apply each row of the mutant table to its own copy of the tree and run the test named for it.
# A mutant is killed only when the copy builds and the test then fails (its own checks or the
# testbench's cycle watchdog). A build error or a wall-clock time-out is not a kill.
set -u
cd "$(dirname "$0")/../.."
out=${BUILD:-build}/mutants
jobs=${JOBS:-$(nproc)}
mkdir -p "$out"

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$out/$id
  rm -rf "$copy" && mkdir -p "$copy"
  cp -r rtl dv syn Makefile "$copy"/

  # replace the line only if it still reads as drawn
  local moved
  if ! moved=$(${PYTHON:-python3} dv/mutants/apply.py "$copy/$file" "$line" "$old" "$new" "$copy/$file" "$file"); then
    echo -e "$id\tline gone"
    return
  fi
  [ -n "$moved" ] && echo "$moved" > "$copy/moved.out"

  # the copies build with the main build's flags, coverage included, so their compiles hit its cache
  local start=$SECONDS
  if ! make -C "$copy" --no-print-directory -s "build-$test" BUILD="$copy/build" JOBS=1 \
      > "$copy/build.out" 2>&1; then
    echo -e "$id\tdoes not build"
    return
  fi
  local built=$SECONDS
  timeout 900 make -C "$copy" --no-print-directory -s "$test" BUILD="$copy/build" JOBS=1 \
    > "$copy/run.out" 2>&1
  local rc=$?
  echo "build $((built - start)) s, run $((SECONDS - built)) s" > "$copy/time.out"
  if [ $rc -eq 124 ]; then
    echo -e "$id\tsurvived (wall-clock time-out)"
  elif [ $rc -ne 0 ]; then
    echo -e "$id\tkilled by $test"
  elif ls dv/mutants/equiv/"${id}"_*.eqy > /dev/null 2>&1; then
    echo -e "$id\tequivalent, proved by dv/mutants/equiv"
  elif grep -q "^$id[[:space:]]" dv/mutants/waivers.txt 2>/dev/null; then
    echo -e "$id\twaived"
  else
    echo -e "$id\tsurvived"
  fi
  rm -rf "$copy/build"
}

# Seconds that the unit's own testbench took to build in this build folder, 0 if it was not built
build_seconds() {
  local log=${BUILD:-build}/unit/${1#unit-}/build.log
  [ -f "$log" ] && sed -n 's/.*Walltime \([0-9]*\).*/\1/p' "$log" | tail -1 | grep . || echo 0
}

# Rows of the slowest units start first, so that they do not finish last
order=$out/order.tsv
while IFS=$'\t' read -r id unit kind file line old new test; do
  case "$id" in id | "#"* | "") continue ;; esac
  if [ -n "${ROWS:-}" ] && [[ " $ROWS " != *" $id "* ]]; then continue; fi
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(build_seconds "$test")" "$id" "$file" "$line" "$old" "$new" "$test"
done < dv/mutants/mutants.tsv | sort -t $'\t' -k1,1nr -s > "$order"

# one job per row, at most $jobs at once; ROWS="M31 M40" runs only those rows
ran=()
while IFS=$'\t' read -r seconds id file line old new test; do
  ran+=("$out/$id.result")
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$id" "$file" "$line" "$old" "$new" "$test" > "$out/$id.result" &
done < "$order"
wait

cat "${ran[@]}" | sort > "$out/results.tsv"
cat "$out/results.tsv"
killed=$(grep -c 'killed' "$out/results.tsv")
survived=$(grep -c 'survived' "$out/results.tsv")
unbuilt=$(grep -c 'line gone\|does not build' "$out/results.tsv")
equivalent=$(grep -c 'equivalent' "$out/results.tsv")
echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $unbuilt not built"

# the equivalence claims above stand only if every proof passes
proofs=0
BUILD=$out dv/mutants/equiv/run.sh || proofs=1
[ "$survived" -eq 0 ] && [ "$unbuilt" -eq 0 ] && [ "$proofs" -eq 0 ]
