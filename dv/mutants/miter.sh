#!/usr/bin/env bash
# Prove a mutant row equivalent with a miter of product and mutant
set -u
cd "$(dirname "$0")/../.."
id=${1:?usage: miter.sh ID SBY TASK...}
sby_file=${2:?usage: miter.sh ID SBY TASK...}
shift 2
tasks=("$@")
table=dv/mutants/mutants.txt
limit=${MUTANT_TIMEOUT:-1200}

# Find the row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ] || [ "${#tasks[@]}" -eq 0 ]; then
  echo "mutant-miter-$id: no such row or no task given"
  echo "TEST FAIL: mutant-miter-$id"
  exit 1
fi
IFS=$'\t' read -r _ _ _ file operator _ old new <<<"$row"
echo "mutant-miter-$id: $operator in $file against the product"

# Copy the RTL twice and apply the fault to the second copy
work=build/mutants/miter-$id
rm -rf "$work"
mkdir -p "$work"
cp -r rtl "$work/product"
cp -r rtl "$work/mutant"
cp "dv/formal/$sby_file" dv/formal/*_miter_fv.sv "$work/"
if ! OLD="$old" NEW="$new" python3 dv/mutants/apply.py "$work/mutant/${file#rtl/}"; then
  echo "TEST FAIL: mutant-miter-$id could not be applied"
  exit 1
fi

# Give every module of the mutant copy the suffix _mutant, so that both
# designs can be read into one wrapper
python3 - "$work/mutant" <<'PY'
import pathlib
import re
import sys
root = pathlib.Path(sys.argv[1])
files = list(root.rglob("*.v"))
names = set()
for path in files:
    names.update(re.findall(r"^\s*module\s+(\w+)", path.read_text(), re.M))
pattern = re.compile(r"\b(" + "|".join(sorted(names)) + r")\b")
for path in files:
    path.write_text(pattern.sub(r"\1_mutant", path.read_text()))
PY

# Run each task: a task whose name ends in _open drops the commit rule and
# must fail, every other task must pass
failed=0
for task in "${tasks[@]}"; do
  echo "mutant-miter-$id: running task $task"
  (cd "$work" && timeout "$limit" sby -f "$sby_file" "$task" >"$task.log" 2>&1)
  status=$(grep -o 'DONE ([A-Z]*' "$work/$task.log" | tail -1 | cut -d'(' -f2)
  summary=$(grep -E 'summary: +(successful|failed assertion)' "$work/$task.log" | head -1 |
    sed 's/.*summary: *//')
  echo "mutant-miter-$id: task $task ${status:-did not finish}: $summary"
  case "$task" in
    *_open)
      # the failure must be a window that differs, not any other check
      where=$(sed -n 's/.*failed assertion [^ ]* at \([^:]*\):\([0-9]*\)\..*/\1 \2/p' <<<"$summary")
      if [ "$status" != FAIL ] || [ -z "$where" ] ||
        ! sed -n "${where#* },+1p" "$work/${where% *}" | grep -q window; then
        failed=1
      fi
      ;;
    *) [ "$status" = PASS ] || failed=1 ;;
  esac
done

if [ "$failed" -ne 0 ]; then
  echo "TEST FAIL: mutant-miter-$id (logs in $work)"
  exit 1
fi
echo "TEST PASS: mutant-miter-$id, the open tasks fail and the others prove the row equivalent"
