#!/usr/bin/env bash
# =============================================================================
# netlist_checks.sh : reset check and top-level tests of a gate netlist
# =============================================================================
# Usage: netlist_checks.sh NETLIST SET WORK_DIR [TEST] [JOBS] [SPEEDUP_TEST]

set -uo pipefail

netlist=$1
set=$2
work=$3
test=${4:-}
jobs=${5:-2}
speedup_test=${6:-}

root=$(cd "$(dirname "$0")/../.." && pwd)
list=$root/dv/tests/cases/top.list
regfile=$root/rtl/sim/fakeregfile_128x64.sv
platform=${FLOW_HOME:-}/platforms/asap7
stdcell=$platform/verilog/stdcell
IFS=_ read -r ports classes slot_cycles <<< "$set"

passed=0
failed=0
checks=2
[ "$slot_cycles" -ge 12 ] && checks=3
mkdir -p "$work"
work=$(cd "$work" && pwd)
netlist=$(realpath -m "$netlist")

# Prints one check's outcome and counts it
record() {
  local name=$1 status=$2 start=$3 log=$4
  echo "netlist $name: $status in $((SECONDS - start)) s ($log)"
  if [ "$status" = PASS ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
}

# ---- Inputs ------------------------------------------------------------------
missing=""
[ -s "$netlist" ] || missing="$missing $netlist"
[ -f "$regfile" ] || missing="$missing $regfile"
cells=("$stdcell"/*RVT*.v)
[ -f "${cells[0]}" ] && [ -f "$stdcell/empty.v" ] || missing="$missing $stdcell/*RVT*.v,empty.v"
libs=("$platform"/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)
[ -f "${libs[0]}" ] || missing="$missing $platform/lib/NLDM/*_RVT_SS_nldm_*.lib"
if [ -n "$missing" ]; then
  echo "netlist checks: missing$missing"
  echo "0 passed, $checks failed"
  exit 1
fi
echo "netlist checks: $netlist at $set"

# ---- Reset from X in Icarus --------------------------------------------------
start=$SECONDS
log=$work/reset.log
status=FAIL
if iverilog -g2012 -DLX_PORTS="$ports" -DLX_CLASSES="$classes" -DLX_SLOT_CYCLES="$slot_cycles" \
    -s tb_lx_gate_reset -o "$work/reset.vvp" "$root/rtl/lx_pkg.sv" \
    "$root/dv/gate/tb_lx_gate_reset.sv" "$netlist" "${cells[@]}" \
    "$stdcell/empty.v" "$regfile" > "$log" 2>&1 \
  && vvp -n "$work/reset.vvp" >> "$log" 2>&1 \
  && grep -q '^reset check: PASS' "$log"; then
  status=PASS
fi
grep -E '^(FAIL|reset check)' "$log" | head -n 24
record reset "$status" $start "$log"

# ---- Top-level tests on the harness ------------------------------------------
# The harness reads top ports only. It is built from a file list of its own,
# which names the flattened netlist and the register-file model and no bound
# checker, because the checkers bind to RTL modules.
start=$SECONDS
gate=$work/harness
log=$work/harness.log
mkdir -p "$gate/rtl"
: > "$log"

# A normal-mode test of the list at this set with unicast and multicast
# traffic, or else the first fanout-four mixed test
if [ -z "$test" ]; then
  test=$(awk -v set="$set" '$2 == set && /--scenario multicast/ && /--uc-load/ \
           && !/--speedup +[1-9]/ && !/STUDY/ { print $1; exit }' "$list")
fi
if [ -z "$test" ]; then
  test=$(awk '$1 ~ /^mc_bernoulli_fanout4_mixed_/ { print $1; exit }' "$list")
fi
tests=("$test")

# The same choice among speedup-mode tests, where the set has the mode
if [ "$slot_cycles" -ge 12 ]; then
  if [ -z "$speedup_test" ]; then
    speedup_test=$(awk -v set="$set" '$2 == set && /--scenario multicast/ && /--uc-load/ \
                     && /--speedup +[1-9]/ && !/STUDY/ { print $1; exit }' "$list")
  fi
  if [ -z "$speedup_test" ]; then
    speedup_test=$(awk '$1 !~ /^#/ && /--scenario multicast/ && /--uc-load/ \
                     && /--speedup +[1-9]/ && !/STUDY/ { print $1; exit }' "$list")
  fi
  tests+=("$speedup_test")
else
  echo "netlist speedup test: not run, set $set has no speedup mode"
fi

# Every test keeps the seed and options of its list line and runs at this set
: > "$gate/test.list"
for name in "${tests[@]}"; do
  awk -v name="$name" -v set="$set" '$1 == name { $2 = set; print }' "$list" >> "$gate/test.list"
  echo "netlist test: $name at $set, seed and options of its list line" | tee -a "$log"
done

built=0
if [ ! -s "$gate/test.list" ]; then
  echo "no test of ${tests[*]} is in $list" >> "$log"
elif ! GATE_LIBS="${libs[*]}" GATE_REGFILE=$regfile GATE_NETLIST=$netlist \
    GATE_OUTPUT=$gate/flat.v TMPDIR=/tmp \
    yosys -q -l "$gate/yosys.log" -c "$root/dv/gate/flatten.tcl" >> "$log" 2>&1; then
  echo "flattening failed, see $gate/yosys.log" >> "$log"
else
  # Files are replaced only when they change, so that an unchanged netlist
  # keeps the harness build up to date.
  printf '%s\n' lx_top_gate.v fakeregfile_128x64.sv > "$gate/lx.f"
  echo "// No bound checkers on a netlist" > "$gate/lx_chk.f"
  for file in flat.v:lx_top_gate.v lx.f:lx.f lx_chk.f:lx_chk.f; do
    cmp -s "$gate/${file%:*}" "$gate/rtl/${file#*:}" || cp "$gate/${file%:*}" "$gate/rtl/${file#*:}"
  done
  ln -sfn "$regfile" "$gate/rtl/fakeregfile_128x64.sv"
  if make --no-print-directory -C "$root/dv" build RTL_DIR="$gate/rtl" BUILD_DIR="$gate/$set" \
      DV_BUILD="$gate" TB_BUILD="$gate/tb" LX_PORTS="$ports" LX_CLASSES="$classes" \
      LX_SLOT_CYCLES="$slot_cycles" JOBS="$jobs" >> "$log" 2>&1 < /dev/null; then
    built=1
    echo "netlist harness flattened and built in $((SECONDS - start)) s"
  else
    tail -n 20 "$log"
    echo "harness build failed"
  fi
fi

# One run per test on the same harness
check=("top-level test" "speedup test")
for index in "${!tests[@]}"; do
  name=${tests[$index]}
  status=FAIL
  run_start=$SECONDS
  if [ $built -eq 1 ]; then
    test_log=$gate/results/$name.log
    rm -f "$gate/results/$name.result"
    TEST_TIMEOUT=${TEST_TIMEOUT:-7200} "$root/dv/tb/run_test.sh" "$gate/test.list" "$name" \
      "$gate/$set/lx_tb" "$gate/results" >> "$log" 2>&1
    [ -f "$gate/results/$name.result" ] && read -r status _ test_log < "$gate/results/$name.result"
    tail -n 8 "$test_log" >> "$log"
    tail -n 4 "$test_log"
  else
    run_start=$start
  fi
  record "${check[$index]} $name" "$status" $run_start "$log"
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
