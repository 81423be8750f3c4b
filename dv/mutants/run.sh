#!/usr/bin/env bash
# Run one mutant of the table on a copy of the tree
set -u
cd "$(dirname "$0")/../.."
id=${1:?usage: run.sh ID}
table=dv/mutants/mutants.txt
limit=${MUTANT_TIMEOUT:-1200}
jobs=${NPROC:-2}

# Find the row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ]; then
  echo "mutant-$id: no such row in $table"
  echo "TEST FAIL: mutant-$id"
  exit 1
fi
IFS=$'\t' read -r _ kind unit file operator test old new <<<"$row"

# Try another test on the row, when asked
test=${MUTANT_TEST:-$test}
echo "mutant-$id: $kind fault in $file ($operator), caught by $test"

# Copy the tree
work=$(mktemp -d "${TMPDIR:-/tmp}/zr-mutant-$id.XXXXXX")
trap 'rm -rf "$work"' EXIT
rsync -a rtl dv mk sw Makefile .verible-lint "$work"/

# Reuse the model and channel libraries of the tree. Sources and libraries
# keep their times, so make rebuilds only what the mutated file feeds. The
# lock of each library keeps a build in progress from being copied.
for lib in model chan; do
  if [ -d "build/$lib" ]; then
    mkdir -p "$work/build/$lib" build/tb
    flock "build/tb/$lib.lock" rsync -a "build/$lib/" "$work/build/$lib/"
    echo "mutant-$id: reusing build/$lib"
  fi
done

# Share the compiler cache of the tree, so that every C++ file the fault
# leaves unchanged is not compiled again
export CCACHE_DIR="${CCACHE_DIR:-$PWD/build/ccache}"

# Apply the fault by its exact old text
if ! OLD="$old" NEW="$new" python3 dv/mutants/apply.py "$work/$file"; then
  echo "TEST FAIL: mutant-$id could not be applied"
  exit 1
fi
echo "mutant-$id: applied, running make test-$test in a copy"

# Run the test, which must fail in simulation. Coverage of a mutant is of no
# use, so its benches are built plain.
log="$work/test.log"
start=$(date +%s)
timeout "$limit" make -C "$work" --no-print-directory "test-$test" NPROC="$jobs" COV=0 >"$log" 2>&1
status=$?
took=$(($(date +%s) - start))
mkdir -p build/mutants
cp "$log" "build/mutants/mutant-$id.log"
echo "mutant-$id: test exited with $status after $took s (log in build/mutants/mutant-$id.log)"

if [ "$status" -eq 124 ]; then
  echo "TEST FAIL: mutant-$id timed out, which is no kill"
  exit 1
fi
if [ "$status" -eq 0 ] && grep -q "^TEST PASS" "$log"; then
  echo "TEST FAIL: mutant-$id survived $test"
  exit 1
fi
if grep -qE "build failed|testbench build|Exiting due to|: error:|No rule to make target" "$log"; then
  tail -20 "$log"
  echo "TEST FAIL: mutant-$id did not build, which is no kill"
  exit 1
fi
grep -m 3 -E "FAIL|Error|mismatch|watchdog" "$log" | sed "s/^/mutant-$id: /"
echo "TEST PASS: mutant-$id killed by $test"
