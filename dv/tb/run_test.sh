#!/usr/bin/env bash
# =============================================================================
# run_test.sh : run one test of a list and write its result line
# =============================================================================
# Usage: run_test.sh LIST NAME BINARY RESULTS_DIR [extra harness options]

set -uo pipefail

list=$1
name=$2
binary=$3
results=$4
shift 4

log=$results/$name.log
result=$results/$name.result
mkdir -p "$results"

# List line: name set seed scenario-and-options
line=$(awk -v name="$name" '$1 == name && $1 !~ /^#/' "$list")
if [ -z "$line" ]; then
  echo "FAIL $name $log" > "$result"
  echo "test $name is not in $list" > "$log"
  exit 0
fi
read -r _ set seed options <<< "$line"

# DUMP and STUDY in the options name the request-matrix dump and the WBA study output
options=${options//DUMP/$results/$name.match}
options=${options//STUDY/${STUDY_FILE:-no-study-output}}

status=FAIL
if [ ! -x "$binary" ]; then
  echo "harness binary $binary is missing" > "$log"
elif timeout "${TEST_TIMEOUT:-1200}" "$binary" --name "$name" --params "$set" --seed "$seed" $options "$@" \
    +verilator+rand+reset+2 "+verilator+seed+$seed" > "$log" 2>&1; then
  status=PASS
fi
echo "$status $name $log" > "$result"
printf '%-4s %s\n' "$status" "$name"
