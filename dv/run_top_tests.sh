#!/usr/bin/env bash
# Run every top-level test on the build it needs, several at once, then report.
# A failing test listed in the known failures still runs and is reported, but
# does not fail the run.
# usage: dv/run_top_tests.sh BUILD_DIR KNOWN_FAILURES JOBS TIMEOUT CONFIG...
set -u
build=$1
known=$2
jobs=$3
limit=$4
shift 4
mkdir -p "$build/logs"

list=$build/logs/tests.txt
: >"$list"
for cfg in "$@"; do
  "$build/$cfg/tb" --list | while read -r name need; do
    if [ "$cfg" = full ] && [ "$need" != full ]; then continue; fi
    if [ "$cfg" != full ] && [ "$need" = full ]; then continue; fi
    echo "$cfg $name" >>"$list"
  done
done

# longest tests first, so the full-size ones do not start last
sort "$list" | xargs -P "$jobs" -L 1 sh -c \
  'timeout '"$limit"' "'"$build"'/$0/tb" "$1" >"'"$build"'/logs/$1.log" 2>&1; echo $? >"'"$build"'/logs/$1.rc"'

passed=0
failed=0
unexpected=0
while read -r cfg name; do
  log=$build/logs/$name.log
  rc=$(cat "$build/logs/$name.rc" 2>/dev/null || echo missing)
  grep -v -e '^PASS ' -e '^FAIL ' -e 'Assertion failed' -e 'Verilog \$stop' "$log" | tail -n 8
  if [ "$rc" = 0 ] && grep -q "^PASS $name\$" "$log"; then
    echo "PASS $name"
    passed=$((passed + 1))
  else
    line=$(grep "^FAIL $name" "$log" | head -n 1)
    [ -n "$line" ] || line="FAIL $name: exit status $rc without a result line"
    if grep -q "^$name[[:space:]]" "$known" 2>/dev/null; then
      echo "$line (known failure)"
    else
      echo "$line"
      unexpected=$((unexpected + 1))
    fi
    failed=$((failed + 1))
  fi
done <"$list"
echo "$passed passed, $failed failed"
[ $unexpected -eq 0 ]
