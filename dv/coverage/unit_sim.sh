#!/usr/bin/env bash
# Stands in for the simulator command of a unit testbench recipe: builds the same sources under
# Verilator with coverage, runs the bench and leaves its counts in the given folder.
# usage: unit_sim.sh OUT_DIR [-f LIST | -D... | -G NAME=VALUE | --top T | --seed N | --random-init | FILE]...
set -euo pipefail
out=$1
shift
: "${COV_VERILATOR:=verilator}"
: "${COV_JOBS:=2}"
: "${COV_SIM_FLAGS:=}"
: "${COV_OPT:=-O1}"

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
    *.sv | *.svh) args+=("$1" "-I$(dirname "$1")"); shift ;;
    *) args+=("$1"); shift ;;
  esac
done
[ -n "$top" ] || { echo "unit_sim.sh: no --top given" >&2; exit 2; }

# one build folder per distinct command line, so that the runs of one recipe keep apart
key=$(printf '%s\n' "$top" "$seed" "$random_init" "${args[@]}" | md5sum | cut -c1-8)
dir=$out/${top}_$key
mkdir -p "$dir"
rm -f "$dir/coverage.dat" "$dir/run.log"

# The C++ compile runs under make of its own, which takes its slots from the job server of a parallel
# run when there is one, and COV_JOBS slots otherwise. The code run once at start is left unoptimized,
# because it holds one call per coverage point and instance.
"$COV_VERILATOR" --cc --exe --main --timing --assert --coverage-line --coverage-user --unroll-count 4 \
  --unroll-stmts 64 $COV_SIM_FLAGS -Wno-fatal -Wno-lint -Wno-style --top-module "$top" -Mdir "$dir/obj" -o sim "${args[@]}" \
  >"$dir/build.log" 2>&1 || { tail -n 20 "$dir/build.log"; echo "unit_sim.sh: $top does not verilate" >&2; exit 3; }
jobs=(-j "$COV_JOBS")
case " ${MAKEFLAGS:-} " in
  *jobserver-auth=*) jobs=() ;;
esac
# A precompiled header was once refused as invalid right after it was written, so a failed compile is
# resumed once before it counts.
compile() {
  make "${jobs[@]}" --no-print-directory -C "$dir/obj" -f "V$top.mk" OPT_FAST="$COV_OPT" OPT_SLOW=-O0 OPT_GLOBAL="$COV_OPT" \
    >>"$dir/build.log" 2>&1
}
compile || compile || { tail -n 20 "$dir/build.log"; echo "unit_sim.sh: $top does not compile" >&2; exit 3; }

plus=("+verilator+seed+$seed" "+verilator+coverage+file+$dir/coverage.dat")
[ -z "$random_init" ] || plus+=(+verilator+rand+reset+2)
status=0
"$dir/obj/sim" "${plus[@]}" >"$dir/run.log" 2>&1 || status=$?
tail -n 3 "$dir/run.log"
[ "$status" -eq 0 ] || { echo "unit_sim.sh: $top exit status $status" >&2; exit 1; }

# a bench that ends without its closing result line did not finish its checks
grep -q -E '^PASS|checks, 0 failures$' "$dir/run.log" ||
  { echo "unit_sim.sh: $top ended without a passing result line" >&2; exit 1; }
[ -s "$dir/coverage.dat" ] || { echo "unit_sim.sh: $top left no counts" >&2; exit 1; }
