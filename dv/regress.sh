#!/usr/bin/env bash
# Run the named test targets and count the results
set -u
cd "$(dirname "$0")/.."
results=build/results
rm -rf "$results"
mkdir -p "$results"
jobs=${REGRESS_JOBS:-$(nproc)}
known=$(grep -v '^#' dv/known_issues.txt 2>/dev/null | awk '{print $1}')

echo "regress: ${#@} tests, $jobs at a time"
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c '
  t={}
  log=build/results/$t.log
  start=$(date +%s)
  if timeout "${REGRESS_TIMEOUT:-1800}" make --no-print-directory "test-$t" >"$log" 2>&1 \
     && grep -q "^TEST PASS" "$log"; then
    touch build/results/$t.pass; echo "regress: $t passed in $(( $(date +%s) - start )) s"
  else
    touch build/results/$t.fail; echo "regress: $t FAILED in $(( $(date +%s) - start )) s (see $log)"
  fi'

passed=0; failed=0; xfail=0
for t in "$@"; do
  if [ -e "$results/$t.pass" ]; then
    passed=$((passed + 1))
  elif grep -qx "$t" <<<"$known"; then
    xfail=$((xfail + 1)); echo "regress: $t is a listed known issue"
  else
    failed=$((failed + 1)); echo "regress: failed $t"
  fi
done
echo "regress: $xfail known issues failed as listed in dv/known_issues.txt"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
