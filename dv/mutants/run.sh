#!/usr/bin/env bash
# Apply each row of the mutant table to its own copy of the tree and run the test named for it.
# A mutant is killed only when the copy builds and the test then fails (its own checks or the
# testbench's cycle watchdog). A build error or a wall-clock time-out is not a kill.
set -u
cd "$(dirname "$0")/../.."
out=${BUILD:-build}/mutants
mkdir -p "$out"
results=$out/results.tsv
: > "$results"
killed=0; survived=0; unbuilt=0

while IFS=$'\t' read -r id unit kind file line old new test; do
  [ "$id" = "id" ] && continue
  copy=$out/$id
  rm -rf "$copy" && mkdir -p "$copy"
  cp -r rtl dv Makefile "$copy"/

  # replace the line only if it still reads as drawn
  if ! ${PYTHON:-python3} - "$copy/$file" "$line" "$old" "$new" <<'PY'
import sys
path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if lines[number - 1].strip() != old:
    sys.exit(1)
indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
lines[number - 1] = indent + new
open(path, "w").write("\n".join(lines))
PY
  then
    echo -e "$id\tline gone" | tee -a "$results"; unbuilt=$((unbuilt + 1)); continue
  fi

  if ! make -C "$copy" --no-print-directory -s "build-$test" BUILD="$copy/build" > "$copy/build.out" 2>&1; then
    echo -e "$id\tdoes not build" | tee -a "$results"; unbuilt=$((unbuilt + 1)); continue
  fi
  timeout 900 make -C "$copy" --no-print-directory -s "$test" BUILD="$copy/build" > "$copy/run.out" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo -e "$id\tsurvived (wall-clock time-out)" | tee -a "$results"; survived=$((survived + 1))
  elif [ $rc -ne 0 ]; then
    echo -e "$id\tkilled by $test" | tee -a "$results"; killed=$((killed + 1))
  elif grep -q "^$id\b" dv/mutants/waivers.txt 2>/dev/null; then
    echo -e "$id\tsurvived, waived" | tee -a "$results"
  else
    echo -e "$id\tsurvived" | tee -a "$results"; survived=$((survived + 1))
  fi
  rm -rf "$copy/build"
done < dv/mutants/mutants.tsv

echo "mutants: $killed killed, $survived survived, $unbuilt not built"
[ $survived -eq 0 ] && [ $unbuilt -eq 0 ]
