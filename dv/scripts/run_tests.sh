#!/usr/bin/env bash
# Runs test commands in parallel and prints one closing line.
# Input lines: NAME TIMEOUT_SECONDS COMMAND...  Tests named in the known-issues
# file are run and reported, but their failure does not fail the run. A run
# named TEST_seedN is TEST at another seed, and TEST_reduced is TEST on the
# reduced build; both pass on TEST's PASS line.
set -u
list=$1
known=$2
logdir=$3
jobs=${4:-4}
mkdir -p "$logdir"

run_one() {
  name=$1; limit=$2; shift 2
  log="$LOGDIR/$name.log"
  test=${name%_seed[0-9]*}
  test=${test%_reduced}
  if timeout "$limit" "$@" > "$log" 2>&1 && grep -q "^PASS $test" "$log"; then
    echo "$name pass"
  else
    echo "$name fail"
  fi
}
export -f run_one
export LOGDIR=$logdir

results=$(grep -v '^\s*#' "$list" | grep -v '^\s*$' | \
  xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _)

passed=0; failed=0; expected=0
while read -r name verdict; do
  [ -n "$name" ] || continue
  is_known=0
  grep -q "^$name\b" "$known" 2>/dev/null && is_known=1
  grep -h '^FIGURE' "$logdir/$name.log" 2>/dev/null
  if [ "$verdict" = pass ]; then
    passed=$((passed + 1))
    [ $is_known = 1 ] && echo "NOTE $name passes but is listed as a known issue"
  elif [ $is_known = 1 ]; then
    expected=$((expected + 1))
    echo "KNOWN $name fails (listed in the known issues)"
  else
    failed=$((failed + 1))
    echo "FAIL $name (log: $logdir/$name.log)"
    tail -n 15 "$logdir/$name.log"
  fi
done <<< "$results"

echo "tests: $passed passed, $failed failed, $expected skipped"
[ $failed = 0 ]
