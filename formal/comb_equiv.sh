#!/usr/bin/env bash
# Prove a combinational module unchanged against an earlier revision: a miter of the two
# versions, solved by SAT. Usage: formal/comb_equiv.sh REV FILE MODULE
set -euo pipefail

rev=$1
file=$2
module=$3
root=$(git rev-parse --show-toplevel)
work=$root/${BUILD:-build}/comb_equiv/$module
mkdir -p "$work"

git -C "$root" show "$rev:$file" | sed "s/^module $module\b/module ${module}_gold/" >"$work/gold.sv"
packages=$(ls "$root"/rtl/idl_pkg.sv "$root"/rtl/*/*_pkg.sv)

cat >"$work/equiv.ys" <<YS
read_slang $(echo $packages) $work/gold.sv $root/$file --top ${module}_gold --top $module
proc
opt_clean
miter -equiv -flatten -make_assert ${module}_gold $module miter
hierarchy -top miter
opt -fast
sat -verify -prove-asserts miter
YS

TMPDIR=/tmp yosys -q -l "$work/equiv.log" "$work/equiv.ys" >/dev/null
if ! grep -q 'SAT proof finished - no model found: SUCCESS' "$work/equiv.log"; then
  echo "$module: not proved equal to $rev, see $work/equiv.log"
  exit 1
fi
echo "$module: equal to $rev"
