#!/usr/bin/env bash
# Random-seed soak of the random top-level tests
#   soak.sh TEST_LIST [RUNS] [FIRST_SEED]
# A test is random when the list runs it under two or more seeds. The runs take the
# random tests in turn, each on the next seed, from FIRST_SEED (default: the time).
set -u
list=$1
runs=${2:-200}
first=${3:-$(date +%s)}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=build/soak
jobs=${JOBS:-$(nproc)}
sim=${SIM_WRAPPER:-tools/sim.sh}
export SIM_CACHE=${SIM_CACHE:-$root/build/sim_cache}
mkdir -p "$out"
rm -f "$out"/*.result

# Keep the first line of each top-level test that the list runs under several seeds
tests=$(grep -vE '^\s*(#|$)' "$list" | awk '$2 == "tb_top" && !/\+RANDOM_INIT/ {
  test = ""
  for (i = 4; i <= NF; i++) if ($i ~ /^\+TEST=/) test = substr($i, 7)
  if (test == "") next
  key = test
  for (i = 4; i <= NF && $i != "--"; i++) key = key " " $i
  seeds[key]++
  if (!(key in line)) {
    order[++count] = key
    name[key] = test
    line[key] = $0
  }
}
END {
  for (k = 1; k <= count; k++) {
    key = order[k]
    if (seeds[key] < 2) continue
    $0 = line[key]
    rest = ""
    for (i = 4; i <= NF; i++) rest = rest " " $i
    print name[key] rest
  }
}')
if [ -z "$tests" ]; then
  echo "no random top-level tests in $list" >&2
  exit 1
fi
count=$(wc -l <<<"$tests")
echo "soak: $runs runs of $count random tests, seeds $first to $((first + runs - 1)), $jobs jobs"
echo "soak: tests $(awk '{printf "%s ", $1}' <<<"$tests")"

run_one() {
  local test seed rest
  read -r test seed rest <<<"$1"
  local name="${test}_${seed}"
  local log="$out/$name.log"
  local start=$SECONDS
  local result=FAIL
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-1200}" "$sim" "$log" tb_top "$seed" $rest
  local rc=$?
  if [ $rc -eq 0 ] && grep -Eq '^[[:space:]]*1 passed, 0 failed[[:space:]]*$' "$log"; then
    result=PASS
  fi
  echo "$result $test seed $seed ($((SECONDS - start)) s)" | tee "$out/$name.result"
}
export -f run_one
export out sim

# Take the tests in turn, one fresh seed per run
for ((i = 0; i < runs; i++)); do
  read -r test rest < <(sed -n "$((i % count + 1))p" <<<"$tests")
  echo "$test $((first + i)) $rest"
done | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}

# Report each failure with its seed and the first error
pass=0
fail=0
for ((i = 0; i < runs; i++)); do
  read -r test _ < <(sed -n "$((i % count + 1))p" <<<"$tests")
  seed=$((first + i))
  name="${test}_${seed}"
  if grep -q '^PASS' "$out/$name.result" 2>/dev/null; then
    pass=$((pass + 1))
    continue
  fi
  fail=$((fail + 1))
  echo "FAILED: $test seed $seed (log $out/$name.log)"
  grep -m 3 -E 'ERROR|[Ee]rror|watchdog|[Aa]ssert' "$out/$name.log" 2>/dev/null | sed 's/^/    /'
done

echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ]
