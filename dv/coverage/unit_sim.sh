#!/usr/bin/env bash
# Stands in for the simulator command of a unit testbench recipe: builds the same sources under
# Verilator with coverage, runs the bench and leaves its counts in the given folder.
# usage: unit_sim.sh OUT_DIR [-f LIST | -D... | -G NAME=VALUE | --top T | --seed N | --random-init | FILE]...
set -euo pipefail
out=$1
shift
: "${COV_VERILATOR:=verilator}"
: "${COV_JOBS:=2}"

args=()
top=
seed=1
random_init=
while [ $# -gt 0 ]; do
  case $1 in
    -f) args+=(-f "$2"); shift 2 ;;
    -G) args+=("-G$2"); shift 2 ;;
    --top) top=$2; shift 2 ;;
    --seed) seed=$2; shift 2 ;;
    --random-init) random_init=1; shift ;;
    *) args+=("$1"); shift ;;
  esac
done
[ -n "$top" ] || { echo "unit_sim.sh: no --top given" >&2; exit 2; }

# one build folder per distinct command line, so that the runs of one recipe keep apart
key=$(printf '%s\n' "$top" "$seed" "$random_init" "${args[@]}" | md5sum | cut -c1-8)
dir=$out/${top}_$key
mkdir -p "$dir"
"$COV_VERILATOR" --binary --timing -j "$COV_JOBS" --assert --coverage-line --coverage-user --unroll-count 4 --unroll-stmts 64 -Wno-fatal -Wno-lint \
  -Wno-style --top-module "$top" -Mdir "$dir/obj" -o sim "${args[@]}" >"$dir/build.log" 2>&1 ||
  { tail -n 20 "$dir/build.log"; echo "unit_sim.sh: $top does not build under Verilator" >&2; exit 3; }

plus=("+verilator+seed+$seed" "+verilator+coverage+file+$dir/coverage.dat")
[ -z "$random_init" ] || plus+=(+verilator+rand+reset+2)
"$dir/obj/sim" "${plus[@]}" >"$dir/run.log" 2>&1 || { tail -n 20 "$dir/run.log"; exit 1; }
tail -n 3 "$dir/run.log"
