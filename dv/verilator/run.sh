#!/usr/bin/env bash
# Verilator regression with coverage
#   run.sh [-t TOP] TEST_LIST [KNOWN_ISSUES_LIST]
# Each test line: name top seed file-lists... [-- plusargs...]
set -u

only=
while getopts t: opt; do
  case $opt in
    t) only=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
list=$(realpath "$1")
known=$(realpath -m "${2:-/dev/null}")
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
# shellcheck source=dv/results.sh
. dv/results.sh

out=build/verilator
jobs=${JOBS:-$(nproc)}
mkdir -p "$out/logs" "$out/cov"

# Pick the tests to run
tests=$(grep -vE '^\s*(#|$)' "$list" | awk -v top="$only" 'top == "" || $2 == top')
if [ -z "$tests" ]; then
  echo "no tests for '${only:-any top}' in $list" >&2
  exit 1
fi

# Name one build per top and set of file lists, in the order of the list
tests=$(awk '{
  lists = ""
  for (i = 4; i <= NF && $i != "--"; i++) lists = lists " " $i
  key = $2 lists
  if (!(key in build)) build[key] = (++count[$2] == 1) ? $2 : $2 "_" count[$2]
  print build[key], $0
}' <<<"$tests")

# Build one simulator from the file lists of its first test
build_one() {
  local build=$1 top rest lists start
  read -r _ _ top _ rest < <(awk -v build="$build" '$1 == build' <<<"$tests" | head -n 1)
  lists=${rest%% -- *}
  rm -f "$out/$build/sim" "$out/$build.done"

  # Flatten the lists, keeping the first of any repeated entry
  # shellcheck disable=SC2086
  sed -e 's/#.*//' -e 's|//.*||' -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' $lists |
    awk 'NF && !seen[$0]++' >"$out/$build.f"

  echo "build $build"
  start=$SECONDS
  if verilator -f dv/verilator/verilator.f -f "$out/$build.f" --top-module "$top" \
    --Mdir "$out/$build" -o sim -j "$build_jobs" >"$out/logs/$build.build.log" 2>&1; then
    echo "build $build done ($((SECONDS - start)) s)"
  else
    echo "build $build FAILED (log $out/logs/$build.build.log)"
    grep -E '^%(Error|Warning)' "$out/logs/$build.build.log" | head -n 20 | sed 's/^/    /'
  fi
  touch "$out/$build.done"
}
export -f build_one

# Share the compile jobs between the two build slots
build_jobs=$(((jobs + 3) / 2))
export tests build_jobs out

# Build the top-level bench in one slot and the other benches in turn in a second one,
# then run the tests of the small benches first. Each test waits for its own build.
builds=$(awk '!seen[$1]++ {print $1}' <<<"$tests")
first=$(awk '$3 == "tb_top" {print $1; exit}' <<<"$tests")
order=$({
  echo "$first"
  grep -v '^tb_top' <<<"$builds"
  grep '^tb_top' <<<"$builds" | grep -vx "$first"
} | grep -v '^$')
for build in $builds; do
  rm -f "$out/$build.done" "$out/$build/sim"
done
xargs -P 2 -I{} bash -c 'build_one "$1"' _ {} <<<"$order" &
builder=$!
export builder
tests=$({
  awk -v first="$first" '$1 != first' <<<"$tests"
  awk -v first="$first" '$1 == first' <<<"$tests"
} | grep -v '^$')

run_one() {
  local build name seed rest plus
  read -r build name _ seed rest <<<"$1"
  plus=()
  case " $rest " in
    *" -- "*) read -r -a plus <<<"${rest#* -- }" ;;
  esac

  # Map the random start state onto Verilator's reset randomization
  local args=(+verilator+seed+"$seed" +verilator+coverage+file+"$out/cov/$name.dat")
  case " ${plus[*]:-} " in
    *" +RANDOM_INIT "*) args+=(+verilator+rand+reset+2) ;;
  esac

  # Wait for the bench's build
  while [ ! -e "$out/$build.done" ] && kill -0 "$builder" 2>/dev/null; do
    sleep 2
  done

  local log="$out/logs/$name.log"
  local start=$SECONDS
  local result=FAIL
  rm -f "$out/cov/$name.dat"
  if [ -x "$out/$build/sim" ]; then
    timeout "${TEST_TIMEOUT:-1200}" "$out/$build/sim" "${args[@]}" "${plus[@]}" >"$log" 2>&1
    local rc=$?
    if [ $rc -eq 0 ] && log_passed "$log"; then
      result=PASS
    fi
  else
    echo "no simulator was built for $build" >"$log"
  fi
  echo "$result $name ($((SECONDS - start)) s)" | tee "$out/logs/$name.result"
}
export -f run_one log_passed
export out

# Run the tests
echo "running $(wc -l <<<"$tests") tests on $jobs jobs"
xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} <<<"$tests"
wait "$builder"

# Count the results
# shellcheck disable=SC2046
report_results "$out/logs" "$known" $(awk '{print $2}' <<<"$tests")
