#!/usr/bin/env bash
# Run the named test targets and count the results
set -u
cd "$(dirname "$0")/.."
results=build/results
rm -rf "$results" build/cov
mkdir -p "$results" build/cov
jobs=${REGRESS_JOBS:-$(nproc)}
known=$(grep -v '^#' dv/known_issues.txt 2>/dev/null | awk '{print $1}')

# Start the long tests and the private bench builds first, so that the last
# jobs of the run are short ones and both cores stay busy to the end
first="top-taps-sat top-taps-sat-prod top-fe-iq lint formal-csr-commit formal-csr-commit-l8
  formal-upd-snap top-fe-skew-p top-fe-skew-m csr-commit csr-regs csr-pslverr mimo-l4-ref
  mimo-l4-test mimo-l8-ref mimo-l8-test mimo-l8-prod"
declare -A given=() early=()
for name in "$@"; do given[$name]=1; done
order=()
for name in $first; do
  [ -n "${given[$name]:-}" ] && { order+=("$name"); early[$name]=1; }
done
for name in "$@"; do
  [ -n "${early[$name]:-}" ] || [ "$name" = coverage ] || order+=("$name")
done

echo "regress: ${#order[@]} tests, $jobs at a time, longest first"
printf '%s\n' "${order[@]}" | xargs -P "$jobs" -I{} bash -c '
  t={}
  log=build/results/$t.log
  start=$(date +%s)
  if timeout "${REGRESS_TIMEOUT:-1800}" make --no-print-directory "test-$t" >"$log" 2>&1 \
     && grep -q "^TEST PASS" "$log"; then
    touch build/results/$t.pass; echo "regress: $t passed in $(( $(date +%s) - start )) s"
  else
    touch build/results/$t.fail; echo "regress: $t FAILED in $(( $(date +%s) - start )) s (see $log)"
  fi'

# Merge the coverage of the runs once they have all ended
if [ -n "${given[coverage]:-}" ]; then
  echo "regress: merging coverage"
  if make --no-print-directory test-coverage >"$results/coverage.log" 2>&1 \
     && grep -q "^TEST PASS" "$results/coverage.log"; then
    touch "$results/coverage.pass"; echo "regress: coverage passed"
  else
    touch "$results/coverage.fail"; echo "regress: coverage FAILED (see $results/coverage.log)"
  fi
  grep '^coverage: ' "$results/coverage.log" | grep -v -e '^coverage: missed' -e '^coverage: bin .* [0-9]*$'
fi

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
