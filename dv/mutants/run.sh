#!/usr/bin/env bash
# Run the mutant table: each row's fault is applied to a copy of the tree, never to
# rtl/ itself, and the row's test runs there. A failing test kills the mutant (the
# testbench's cycle watchdog counts as a failure). A copy that does not build, a
# line that is gone and a wall-clock time-out are not kills: the row did not run.
#
# A survivor listed in equivalent.tsv (id, module, signals left unmatched, reason)
# is checked by eqy, module against module; a proof makes it equivalent. The module
# may have interface ports. Where the module column names a proof target of the
# Makefile (formal-FILE.TASK) instead, that proof runs on the mutated copy and must
# show that the changed expression is never selected; it then counts as equivalent. A survivor listed in known.tsv still needs a new test or a
# proof. It is a known issue, listed in the README, and does not fail the run.
#
# usage: dv/mutants/run.sh [-b] [-e EQUIVALENT] [-j JOBS] [-s FIFO] [-t SECONDS] [-w WAIVED] TABLE [UNIT...]
# Only rows of the units named run; with none named, every row runs. With -b the
# mutated copies are only built, to check new rows before the table is committed.
# With -s, the fifo of make's job server, the rows share make's job slots.
set -u

jobs=4
limit=600
waived=dv/mutants/waived.tsv
equivalent=dv/mutants/equivalent.tsv
known=dv/mutants/known.tsv
build_only=0
fifo=""
while getopts "be:j:s:t:w:" option; do
  case $option in
    b) build_only=1 ;;
    e) equivalent=$OPTARG ;;
    j) jobs=$OPTARG ;;
    s) fifo=$OPTARG ;;
    t) limit=$OPTARG ;;
    w) waived=$OPTARG ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))
table=${1:?table}
shift
units=" $* "

root=$(pwd)
# BUILD may be absolute, as make passes it on unchanged
build=${BUILD:-build}
[[ $build == /* ]] || build=$root/$build
work=$build/mutants
make=${MAKE:-make}
mkdir -p "$work"

# eqy: the module of the copy against the same module of the tree
prove() {
  local copy=$1 module=$2 unmatched=$3 side tree name
  local files
  files=$(grep -v '^[[:space:]]*$' "$root/rtl/idl_top.f")
  {
    for side in gold gate; do
      tree=$root
      [ $side = gate ] && tree=$copy
      echo "[$side]"
      echo "read_slang --allow-toplevel-iface-ports $(echo "$files" | sed "s|^|$tree/|" | tr '\n' ' ') --top $module"
      echo "prep -top $module"
      echo "memory_map"
      echo
    done
    echo "[match *]"
    for name in $unmatched; do
      echo "gold-nomatch $name"
      echo "gate-nomatch $name"
    done
    echo
    echo "[strategy sby]"
    echo "use sby"
    echo "depth 2"
    echo "engine smtbmc yices"
  } >"$copy/equivalence.eqy"
  (cd "$copy" && eqy -j 2 -f equivalence.eqy) >"$copy/eqy.log" 2>&1
}

# A mutant can make a testbench print an error in every cycle, gigabytes in all, so only the head and
# the tail of a test's output are kept. The whole output is still read, so the test runs to its end.
clip_log() {
  awk -v head=20000 -v tail=2000 '
    NR <= head { print; next }
    { kept[NR % tail] = $0 }
    END {
      if (NR > head) {
        first = NR - tail + 1
        if (first <= head) first = head + 1
        if (first > head + 1) printf "(%d lines left out)\n", first - head - 1
        for (n = first; n <= NR; n++) print kept[n % tail]
      }
    }' >"$1"
}

# one row: copy, apply, build, run; the outcome goes to $work/ID/result
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/Makefile" "$root/rtl" "$root/dv" "$root/tools" "$root/formal" "$copy/"
  [ -d "$root/model" ] && cp -r "$root/model" "$copy/"

  local found
  found=$(python3 "$root/dv/mutants/apply.py" "$table" "$id" "$copy" 2>&1)
  if [ "$found" = gone ]; then
    echo "gone: $file:$line was changed or removed since the row was drawn" >"$copy/result"
    return
  elif ! [[ $found =~ ^[0-9]+$ ]]; then
    echo "not applied: $found" >"$copy/result"
    return
  fi
  local moved=""
  [ "$found" != "$line" ] && moved=" (line now $found)"

  if ! (cd "$copy" && $make --no-print-directory BUILD=build 'SV_SIM=$(SV_SIM_BUILD_ONLY)' "$test") \
    >"$copy/build.log" 2>&1; then
    echo "not built$moved: see $copy/build.log" >"$copy/result"
    return
  fi
  if [ $build_only -eq 1 ]; then
    echo "built$moved" >"$copy/result"
    return
  fi

  local start status
  start=$(date +%s)
  (cd "$copy" && timeout "$limit" $make --no-print-directory BUILD=build "$test") 2>&1 | clip_log "$copy/test.log"
  status=${PIPESTATUS[0]}
  local took=$(($(date +%s) - start))s
  if [ $status -eq 0 ]; then
    local module unmatched
    IFS=$'\t' read -r _ module unmatched _ < <(awk -F'\t' -v id="$id" '$1 == id' "$equivalent" 2>/dev/null)
    if [[ ${module:-} == formal-* ]]; then
      local proved=0
      (cd "$copy" && $make --no-print-directory BUILD=build "$module") >"$copy/proof.log" 2>&1 && proved=1
      # the proof tool's own log names the files of the copy that it read
      cp "$copy/build/formal/${module#formal-}.log" "$copy/proof_tool.log" 2>/dev/null
      if [ $proved -eq 1 ]; then
        echo "equivalent$moved: $test passed in $took, $module proved the changed expression unused" >"$copy/result"
      else
        echo "survived$moved: $test passed in $took, $module did not pass" >"$copy/result"
      fi
    elif [ -n "${module:-}" ] && prove "$copy" "$module" "$unmatched"; then
      echo "equivalent$moved: $test passed in $took, eqy proved $module unchanged" >"$copy/result"
    else
      echo "survived$moved: $test passed in $took" >"$copy/result"
    fi
  elif [ $status -eq 124 ]; then
    echo "timed out$moved: $test ran past ${limit}s" >"$copy/result"
  else
    echo "killed$moved: $test failed in $took" >"$copy/result"
  fi
}

# the copy's sources and builds go once a row has its outcome, so that the table fits the disk of a CI
# machine; the logs, the result and the applied file's diff stay
run_and_clean() {
  local id=$1 file=$2
  run_row "$@"
  local copy=$work/$id
  [ -f "$copy/rtl/${file#rtl/}" ] && diff -u "$root/$file" "$copy/$file" >"$copy/fault.diff" 2>/dev/null
  rm -rf "$copy/rtl" "$copy/dv" "$copy/tools" "$copy/model" "$copy/formal" "$copy/build" "$copy/Makefile" \
    "$copy/equivalence"
}

# Slots of make's job server: the first row runs in the slot of the make recipe that started this
# script, and each further row beside it holds a token read from the fifo, given back once a row ends.
tokens=""
if [ -n "$fifo" ]; then
  exec {slots}<>"$fifo"
  trap 'printf "%s" "$tokens" >&"$slots"' EXIT
fi

take_slot() {
  [ -n "$fifo" ] || return 0
  local token running
  while :; do
    running=$(jobs -rp | wc -l)
    while [ ${#tokens} -gt "$running" ]; do
      printf '%s' "${tokens:0:1}" >&"$slots"
      tokens=${tokens:1}
    done
    [ ${#tokens} -ge "$running" ] && return 0
    # a short wait, so that the tokens of rows that end meanwhile go back
    if read -r -N 1 -t 5 -u "$slots" token; then
      tokens+=$token
    fi
  done
}

ids=()
while IFS=$'\t' read -r id file line kind old new test; do
  case $id in "#"* | id | "") continue ;; esac
  unit=${id%-*}
  if [ "$units" != "  " ] && [[ $units != *" $unit "* ]]; then
    continue
  fi
  ids+=("$id")
  rm -f "$work/$id/result"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  take_slot
  run_and_clean "$id" "$file" "$line" "$old" "$new" "$test" &
done <"$table"
wait
if [ -n "$fifo" ]; then
  printf '%s' "$tokens" >&"$slots"
  tokens=""
fi

if [ $build_only -eq 1 ]; then
  status=0
  for id in "${ids[@]}"; do
    result=$(cat "$work/$id/result" 2>/dev/null || echo "no result")
    echo "mutant $id: $result"
    [[ $result == built* ]] || status=1
  done
  exit $status
fi

# at most two survivors may be waived, each with a reason
waivers=0
[ -f "$waived" ] && waivers=$(grep -cv -e '^#' -e '^[[:space:]]*$' "$waived")
if [ "$waivers" -gt 2 ]; then
  echo "mutants: $waived waives $waivers survivors, at most 2 may be waived"
  exit 1
fi

killed=0
proved=0
survived=0
excused=0
known_left=0
missed=0
for id in "${ids[@]}"; do
  result=$(cat "$work/$id/result" 2>/dev/null || echo "no result")
  case $result in
    killed*) killed=$((killed + 1)) ;;
    equivalent*) proved=$((proved + 1)) ;;
    survived*)
      reason=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$waived" 2>/dev/null)
      pending=$(awk -F'\t' -v id="$id" '$1 == id { print $2 }' "$known" 2>/dev/null)
      if [ -n "$reason" ]; then
        result="$result; waived: $reason"
        excused=$((excused + 1))
      elif [ -n "$pending" ]; then
        result="$result; known issue: $pending"
        known_left=$((known_left + 1))
      else
        survived=$((survived + 1))
      fi
      ;;
    *) missed=$((missed + 1)) ;;
  esac
  echo "mutant $id: $result"
done
echo "mutants: $killed killed, $proved proved equivalent, $survived survived, $excused waived, $known_left known survivors, $missed did not run"
echo "mutants: $((killed + proved + excused)) passed, $known_left known issues, $((survived + missed)) failed"
[ ${#ids[@]} -gt 0 ] && [ $survived -eq 0 ] && [ $missed -eq 0 ]
