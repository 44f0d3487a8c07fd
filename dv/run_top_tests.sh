#!/usr/bin/env bash
# Run one top-level test, or report the tests of one build. Each test's log, exit status, wall-clock
# seconds and CPU seconds go to BUILD_DIR/logs; the log ends with the test's simulated cycles. The CPU
# seconds hardly change with the load of the machine, where the wall-clock seconds do.
# A test that passed every check but missed figures ends with the status 3 and a result line naming them. It
# counts as a known failure only if each of those figures is listed for it in the known failures (a line
# of the test's name, the figure's and the reason); any other end of a listed test fails the report.
# A test is stopped by a limit of CPU seconds, which a loaded machine does not bring closer, and by a far
# longer wall-clock limit for a process that stops taking CPU time.
# usage: dv/run_top_tests.sh run BUILD_DIR CONFIG TEST CPU_LIMIT TIMEOUT
#        dv/run_top_tests.sh report BUILD_DIR CONFIG LISTED_AS KNOWN_FAILURES TEST...
#        dv/run_top_tests.sh verdict BUILD_DIR TEST KNOWN_FAILURES
set -u
mode=$1
build=$2
logs=$build/logs
mkdir -p "$logs"

# pass, known (only listed figures missed) or fail, with the reason
verdict() {
  local name=$1 known=$2 log=$logs/$1.log rc figures figure unlisted=""
  rc=$(cat "$logs/$name.rc" 2>/dev/null || echo missing)
  if [ "$rc" = 0 ] && grep -qx "PASS $name" "$log"; then
    echo pass
    return
  fi
  if [ "$rc" = 3 ]; then
    figures=$(sed -n "s/^MISSED $name: //p" "$log" | tail -n 1)
    if [ -z "$figures" ]; then
      echo "fail: exit status 3 without its MISSED line"
      return
    fi
    for figure in $figures; do
      awk -v test="$name" -v figure="$figure" '$1 == test && $2 == figure { found = 1 } END { exit !found }' \
        "$known" 2>/dev/null || unlisted="$unlisted $figure"
    done
    if [ -z "$unlisted" ]; then
      echo "known: missed $figures"
    else
      echo "fail: missed$unlisted, not listed for it"
    fi
    return
  fi
  case $rc in
    0) echo "fail: exit status 0 without its PASS line" ;;
    1) echo "fail: a check failed" ;;
    124) echo "fail: wall-clock limit" ;;
    152) echo "fail: CPU-time limit" ;;
    *) echo "fail: exit status $rc" ;;
  esac
}

if [ "$mode" = verdict ]; then
  verdict "$3" "$4"
  exit 0
fi

cfg=$3

if [ "$mode" = run ]; then
  name=$4
  cpu_limit=$5
  limit=$6
  rm -f "$logs/$name.rc" "$logs/$name.seconds" "$logs/$name.cpu"
  TIMEFORMAT='%R %U %S'
  { time (ulimit -S -t "$cpu_limit" && timeout "$limit" "$build/$cfg/tb" "$name" >"$logs/$name.log" 2>&1); } \
    2>"$logs/$name.time"
  status=$?
  # the shell may report a signal ahead of the times
  read -r wall user sys < <(tail -n 1 "$logs/$name.time")
  rm -f "$logs/$name.time"
  printf '%.0f\n' "$wall" >"$logs/$name.seconds"
  awk -v user="$user" -v sys="$sys" 'BEGIN { printf "%.0f\n", user + sys }' >"$logs/$name.cpu"
  echo $status >"$logs/$name.rc"
  exit 0
fi

listed_as=$4
known=$5
shift 5

# the tests that make ran must be exactly those that the build lists for itself
listed=$("$build/$cfg/tb" --list | awk -v kind="$listed_as" '$2 == kind { print $1 }' | sort)
given=$(printf '%s\n' "$@" | sort)
if [ -z "$listed" ] || [ "$listed" != "$given" ]; then
  echo "top-level tests of the $cfg build: the registrations read by make differ from --list"
  diff <(echo "$given") <(echo "$listed")
  exit 1
fi

passed=0
failed=0
unexpected=0
for name in $listed; do
  log=$logs/$name.log
  grep -v -e '^PASS ' -e '^FAIL ' -e '^MISSED ' -e '^cycles ' -e 'Assertion failed' -e 'Verilog \$stop' "$log" 2>/dev/null | tail -n 8
  seconds=$(cat "$logs/$name.seconds" 2>/dev/null || echo "?")
  cpu=$(cat "$logs/$name.cpu" 2>/dev/null || echo "?")
  cycles=$(sed -n 's/^cycles \([0-9]*\).*/\1/p' "$log" 2>/dev/null | tail -n 1)
  took="$seconds s, $cpu s of CPU, ${cycles:-?} cycles"
  result=$(verdict "$name" "$known")
  case $result in
    pass)
      echo "PASS $name ($took)"
      passed=$((passed + 1))
      ;;
    known*)
      echo "MISSED $name: ${result#known: missed } (known failure; $took)"
      failed=$((failed + 1))
      ;;
    *)
      line=$(grep -e "^FAIL $name" "$log" 2>/dev/null | head -n 1)
      echo "${line:-FAIL $name} (${result#fail: }; $took)"
      failed=$((failed + 1))
      unexpected=$((unexpected + 1))
      ;;
  esac
done
echo "$cfg build: $passed passed, $failed failed"
[ $unexpected -eq 0 ]
