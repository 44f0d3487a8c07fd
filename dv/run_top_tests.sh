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

list=$build/logs/tests-$(echo "$@" | tr ' ' -).txt
: >"$list"
for cfg in "$@"; do
  "$build/$cfg/tb" --list | while read -r name need; do
    if [ "$cfg" = full ] && [ "$need" != full ]; then continue; fi
    if [ "$cfg" != full ] && [ "$need" = full ]; then continue; fi
    echo "$cfg $name" >>"$list"
  done
done

# Long tests start first, so that none of them starts last: the full-size ones, then those whose
# names begin with a word of TOP_FIRST, then the rest. Each test's time goes beside its log.
awk -v first="${TOP_FIRST:-}" '
  BEGIN { n = split(first, prefix, " ") }
  {
    rank = 2
    for (i = 1; i <= n; i++) if (index($2, prefix[i]) == 1) rank = 1
    if ($1 == "full") rank = 0
    print rank, $0
  }' "$list" | sort -k1,1n -k3 | cut -d' ' -f2- | xargs -P "$jobs" -L 1 sh -c \
  'start=$(date +%s)
   timeout '"$limit"' "'"$build"'/$0/tb" "$1" >"'"$build"'/logs/$1.log" 2>&1
   echo $? >"'"$build"'/logs/$1.rc"
   echo $(($(date +%s) - start)) >"'"$build"'/logs/$1.seconds"'

passed=0
failed=0
unexpected=0
while read -r cfg name; do
  log=$build/logs/$name.log
  rc=$(cat "$build/logs/$name.rc" 2>/dev/null || echo missing)
  grep -v -e '^PASS ' -e '^FAIL ' -e 'Assertion failed' -e 'Verilog \$stop' "$log" | tail -n 8
  seconds=$(cat "$build/logs/$name.seconds" 2>/dev/null || echo "?")
  if [ "$rc" = 0 ] && grep -q "^PASS $name\$" "$log"; then
    echo "PASS $name ($seconds s)"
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
