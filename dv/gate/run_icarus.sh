#!/bin/sh
# Usage: run_icarus.sh BUILD_FOLDER NETLIST [iverilog options]
set -u

out=$1
netlist=$2
shift 2
cell_dir=${GATE_CELL_DIR:?}
memory_kb=${GATE_MEMORY:-8000000}
timeout_s=${GATE_TIMEOUT:-5400}
sample_s=${GATE_SAMPLE:-60}
tb=$(cd "$(dirname "$0")" && pwd)/tb_gate.v
macros="rtl/macros/fakeram7_2048x39.v rtl/macros/fakeregfile_128x64.v"

fail() {
  echo "gate: $*"
  exit 1
}

[ -f "$netlist" ] || fail "no netlist at $netlist"
mkdir -p "$out/cells"
rm -f "$out/summary.txt" "$out/run.log" "$out/progress.log" "$out/compile.time" \
  "$out/run.time" "$out/tb_gate.vvp"

# Function-only cell models
# The timing section of every ASAP7 model (specify block, timing checks and the gates that
# only feed their conditions) is dropped, and the delayed copies of the pins become the pins.
# Icarus ignores the timing checks anyway, but the extra gates toggle with every clock edge,
# and with them the layout netlist did not compile within 8 GB.
for model in "$cell_dir"/*RVT*.v; do
  name=$(basename "$model")
  sed -e '/\/\/ Timing$/,/endspecify/d' -e '/^\twire delayed_/d' -e 's/delayed_//g' \
    "$model" > "$out/cells/$name"
  [ "$(grep -c '^module' "$model")" -eq "$(grep -c '^module' "$out/cells/$name")" ] \
    || fail "lost a module while stripping $name"
done
cp "$cell_dir/empty.v" "$out/cells/empty.v"
! grep -l 'specify\|delayed_' "$out"/cells/*.v || fail "timing left in the cell models"

cells=$(grep -c -E '^ *[A-Za-z0-9_]+_ASAP7_75t_R |^ *fake(ram|regfile)[0-9a-z_]+ ' "$netlist")
echo "netlist: $netlist, $cells cells" | tee "$out/summary.txt"

# Compile
(
  ulimit -v "$memory_kb"
  exec /usr/bin/time -f '%e %U %S %M' -o "$out/compile.time" \
    "${IVERILOG:-iverilog}" -g2012 -o "$out/tb_gate.vvp" -s tb_gate "$@" "$tb" "$netlist" \
    $macros "$out"/cells/*.v
) > "$out/build.log" 2>&1
compile_rc=$?
tail -1 "$out/compile.time" | awk '{ printf "compile: %.0f s, %.0f s CPU, %d MB\n", $1, $2 + $3, $4 / 1024 }' \
  | tee -a "$out/summary.txt"
if [ $compile_rc -ne 0 ]; then
  grep -v 'sorry: ifnone\|Timing checks are not' "$out/build.log" | tail -20
  fail "compile failed (exit $compile_rc)"
fi

# Run
# Every sample gives the wall and CPU seconds, the resident size and the testbench's last
# progress line, from which we take the simulated time per CPU minute.
(
  cd "$out" || exit 1
  ulimit -v "$memory_kb"
  exec /usr/bin/time -f '%e %U %S %M' -o run.time "${VVP:-vvp}" -n tb_gate.vvp
) > "$out/run.log" 2>&1 &
time_pid=$!
ticks=$(getconf CLK_TCK)
start=$(date +%s)
timed_out=0
last_sample=$start

while kill -0 "$time_pid" 2> /dev/null; do
  sleep 5
  now=$(date +%s)
  sim_pid=$(pgrep -P "$time_pid" | head -1)
  if [ $((now - start)) -ge "$timeout_s" ]; then
    timed_out=1
    [ -n "$sim_pid" ] && kill "$sim_pid"
    break
  fi
  if [ -n "$sim_pid" ] && [ $((now - last_sample)) -ge "$sample_s" ]; then
    last_sample=$now
    cpu=$(awk -v ticks="$ticks" '{ printf "%d", ($14 + $15) / ticks }' "/proc/$sim_pid/stat" 2> /dev/null)
    rss=$(awk '/^VmRSS/ { printf "%d", $2 / 1024 }' "/proc/$sim_pid/status" 2> /dev/null)
    line=$(grep '^[0-9]* ns: ' "$out/run.log" | tail -1)
    echo "wall $((now - start)) s, CPU ${cpu:-?} s, RSS ${rss:-?} MB: ${line:-loading}" \
      | tee -a "$out/progress.log"
  fi
done
wait "$time_pid"
run_rc=$?

tail -12 "$out/run.log"
if [ -s "$out/run.time" ] && [ $timed_out -eq 0 ]; then
  sim_ns=$(sed -n 's/.*\$finish called at \([0-9]*\) (1ps).*/\1/p' "$out/run.log")
  tail -1 "$out/run.time" | awk -v sim_ns="${sim_ns:-0}" '{
    cpu = $2 + $3
    rate = cpu > 0 ? sim_ns / 1e6 / (cpu / 60) : 0
    printf "run: %.0f s, %.0f s CPU, %d MB, %.1f us simulated, %.2f us per CPU minute\n",
      $1, cpu, $4 / 1024, sim_ns / 1e6, rate }' \
    | tee -a "$out/summary.txt"
fi
[ $timed_out -eq 0 ] || echo "run: not finished within $timeout_s s" >> "$out/summary.txt"
[ $timed_out -eq 0 ] || fail "not finished within $timeout_s s"
[ $run_rc -eq 0 ] || fail "simulator exit $run_rc"
grep -q '^TEST PASSED' "$out/run.log" || fail "test failed"
