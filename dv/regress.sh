#!/usr/bin/env bash
# Run the named test targets and count the results
set -u
cd "$(dirname "$0")/.."
results=build/results
rm -rf "$results" build/cov
mkdir -p "$results" build/cov
jobs=${REGRESS_JOBS:-$(nproc)}

# Allow an hour a row, because a row that needs a top-level bench waits for
# the benches that are built before it
export REGRESS_TIMEOUT=${REGRESS_TIMEOUT:-3600}
known=$(grep -v '^#' dv/known_issues.txt 2>/dev/null | awk '{print $1}')

# Start the long tests, the long mutant rows and the private bench builds
# first, so that the last jobs of the run are short ones and every core
# stays busy to the end
first="lint-l52 elab measure-target1 measure-ber top-taps-sat-prod top-fe-iq top-taps-sat formal-csr-commit formal-csr-commit-l8
  formal-upd-snap top-fe-skew-p top-fe-skew-m csr-commit csr-regs csr-pslverr mimo-l4-ref
  mimo-l4-test mimo-l8-ref mimo-l8-test mimo-l8-prod mutant-02 mutant-113 mutant-52 mutant-53 mutant-56
  mutant-59 mutant-60 mutant-51 mutant-15"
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

  # Time the row with its children, so that the processor time of a build
  # is charged to the row that ran it
  TIMEFORMAT="%U %S"
  { time { timeout "$REGRESS_TIMEOUT" make --no-print-directory "test-$t" >"$log" 2>&1 \
      && grep -q "^TEST PASS" "$log"; }; } 2>build/results/$t.time
  status=$?
  wall=$(( $(date +%s) - start ))
  cpu=$(awk "NF == 2 && \$1 ~ /^[0-9.]+\$/ { cpu = \$1 + \$2 } END { printf \"%d\", cpu }" build/results/$t.time)
  echo "$wall $cpu" >build/results/$t.time
  if [ "$status" -eq 0 ]; then
    touch build/results/$t.pass; echo "regress: $t passed in $wall s, CPU $cpu s"
  else
    touch build/results/$t.fail; echo "regress: $t FAILED in $wall s, CPU $cpu s (see $log)"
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

# Sum the processor time, list the rows that took most and estimate the
# run on two cores
for t in "$@"; do
  [ -e "$results/$t.time" ] && echo "$t $(cat "$results/$t.time")"
done | sort -k3,3nr | awk '
  NR <= 10 { printf "regress: CPU %d s, wall %d s in %s\n", $3, $2, $1 }
  { cpu += $3; if ($2 > longest) longest = $2 }
  END { printf "regress: CPU %d s in all, longest row %d s, about %d s on 2 cores\n",
        cpu, longest, cpu / 2 + longest }'

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
