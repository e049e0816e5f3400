#!/usr/bin/env bash
# Run one simulation for the regression runner
#   sim.sh LOG TOP SEED [FILE_LISTS...] [-- PLUSARGS...]
#   SIM_CACHE=DIR sim.sh ...    keep the compiled design in DIR for the next run
set -u
log=$1
top=$2
seed=$3
shift 3

args=()
plus=()
while [ $# -gt 0 ]; do
  if [ "$1" = "--" ]; then
    shift
    plus=("$@")
    break
  fi
  args+=(-f "$1")
  shift
done

mkdir -p "$(dirname "$log")"
case " ${plus[*]:-} " in
  *" +RANDOM_INIT "*)
    extra=(--two-state=random:"$seed" --two-state-module smb_top)
    ;;
  *)
    extra=()
    ;;
esac

# Run on one thread, because the runners start one simulation per core. The default
# threads spin against each other on a full machine and add system time.
extra+=(--threads 1)
if [ -n "${SIM_CACHE:-}" ]; then
  mkdir -p "$SIM_CACHE"
  extra+=(--cache "$SIM_CACHE")
fi
exec poppy sim --error-exit 1 --stop-after-errors 1 --timescale 1ns/1ps "${args[@]}" --top "$top" --seed "$seed" "${extra[@]}" "${plus[@]}" >"$log" 2>&1
