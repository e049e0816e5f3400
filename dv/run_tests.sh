#!/usr/bin/env bash
# Regression runner
#   run_tests.sh TEST_LIST KNOWN_ISSUES_LIST
# Each test line: name top seed file-lists... [-- plusargs...]
# A test passes when the simulator exits 0 and its log ends with "1 passed, 0 failed"
# or, for a unit bench, with "N passed, 0 failed" for some N > 0.
set -u
list=$1
known=$2
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
# shellcheck source=dv/results.sh
. dv/results.sh
out=build/test
mkdir -p "$out"
rm -f "$out"/*.result
jobs=${JOBS:-$(nproc)}
sim=${SIM_WRAPPER:-tools/sim.sh}

# Share one compiled design between the runs of each bench
export SIM_CACHE=${SIM_CACHE:-$root/build/sim_cache}

run_one() {
  local line=$1
  local name top seed rest
  read -r name top seed rest <<<"$line"
  local log="$out/$name.log"
  local start=$SECONDS
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-1200}" "$sim" "$log" "$top" "$seed" $rest
  local rc=$?
  local result=FAIL
  if [ $rc -eq 0 ] && log_passed "$log"; then
    result=PASS
  fi
  echo "$result $name ($((SECONDS - start)) s)" | tee "$out/$name.result"
}
export -f run_one log_passed
export out sim

echo "Running $(grep -cvE '^\s*(#|$)' "$list") tests from $list on $jobs jobs"
grep -vE '^\s*(#|$)' "$list" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

# shellcheck disable=SC2046
report_results "$out" "$known" $(grep -vE '^\s*(#|$)' "$list" | awk '{print $1}')
