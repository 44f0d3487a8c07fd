#!/usr/bin/env bash
# Run one top-level test, or report the tests of one build. Each test's log, exit status, wall-clock
# seconds and CPU seconds go to BUILD_DIR/logs; the log ends with the test's simulated cycles. The CPU
# seconds hardly change with the load of the machine, where the wall-clock seconds do.
# A failing test listed in the known failures is reported, but does not fail the report.
# A test is stopped by a limit of CPU seconds, which a loaded machine does not bring closer, and by a far
# longer wall-clock limit for a process that stops taking CPU time.
# usage: dv/run_top_tests.sh run BUILD_DIR CONFIG TEST CPU_LIMIT TIMEOUT
#        dv/run_top_tests.sh report BUILD_DIR CONFIG LISTED_AS KNOWN_FAILURES TEST...
set -u
mode=$1
build=$2
cfg=$3
logs=$build/logs
mkdir -p "$logs"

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
  rc=$(cat "$logs/$name.rc" 2>/dev/null || echo missing)
  grep -v -e '^PASS ' -e '^FAIL ' -e '^cycles ' -e 'Assertion failed' -e 'Verilog \$stop' "$log" 2>/dev/null | tail -n 8
  seconds=$(cat "$logs/$name.seconds" 2>/dev/null || echo "?")
  cpu=$(cat "$logs/$name.cpu" 2>/dev/null || echo "?")
  cycles=$(sed -n 's/^cycles \([0-9]*\).*/\1/p' "$log" 2>/dev/null | tail -n 1)
  took="$seconds s, $cpu s of CPU, ${cycles:-?} cycles"
  if [ "$rc" = 0 ] && grep -q "^PASS $name\$" "$log"; then
    echo "PASS $name ($took)"
    passed=$((passed + 1))
  else
    line=$(grep "^FAIL $name" "$log" 2>/dev/null | head -n 1)
    [ -n "$line" ] || line="FAIL $name: exit status $rc without a result line"
    [ "$rc" = 124 ] && line="$line (wall-clock limit)"
    [ "$rc" = 152 ] && line="$line (CPU-time limit)"
    if grep -q "^$name[[:space:]]" "$known" 2>/dev/null; then
      echo "$line (known failure; $took)"
    else
      echo "$line ($took)"
      unexpected=$((unexpected + 1))
    fi
    failed=$((failed + 1))
  fi
done
echo "$cfg build: $passed passed, $failed failed"
[ $unexpected -eq 0 ]
