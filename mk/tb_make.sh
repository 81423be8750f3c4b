#!/usr/bin/env bash
# Compile a Verilated top-level bench
set -euo pipefail
dir=${1:?usage: tb_make.sh DIR JOBS [MAKE VARIABLES]}
jobs=${2:?usage: tb_make.sh DIR JOBS [MAKE VARIABLES]}
shift 2
prefix=Vzr_tb_top

# List one class set of the generated makefile
classes() {
  awk -v set="$1" '$1 == set { on = 1; next } on && NF == 0 { on = 0 } on && $1 != "\\" { print $1 }' \
    "$dir/${prefix}_classes.mk"
}

# Move the initial process of the testbench to the slow files. It is one
# coroutine of about 400,000 lines that runs once per test, and gcc 12 spends
# more than 25 minutes on it at -O1. Smaller files hold the coroutines of the
# forks and of the other initial blocks, so the largest file that defines one
# is taken.
initial=""
size=0
for file in $(grep -l "^VlCoroutine [A-Za-z0-9_]*_eval_initial__TOP__zr_tb_top__Vtiming[A-Za-z0-9_]*(.*) {$" \
  "$dir"/${prefix}_*.cpp || true); do
  case $file in *_vm_classes_*) continue ;; esac
  bytes=$(stat -c %s "$file")
  if [ "$bytes" -gt "$size" ]; then
    size=$bytes
    initial=$(basename "$file" .cpp)
  fi
done
if [ -z "$initial" ]; then
  echo "tb: no initial process found in $dir" >&2
  exit 1
fi
echo "tb: compiling $initial with the slow files"

# Take it out of its file group. Verilator leaves a file that large out of
# the groups at 8 lanes but not at 52.
fast=""
slow="$(classes VM_CLASSES_SLOW | tr '\n' ' ') $initial"
for class in $(classes VM_CLASSES_FAST); do
  [ "$class" = "$initial" ] && continue
  sed -i "/^#include \"$initial.cpp\"$/d" "$dir/$class.cpp"
  fast="$fast $class"
done

exec make --no-print-directory -C "$dir" -f "$prefix.mk" -j "$jobs" "$@" \
  "VM_CLASSES_FAST=${fast# }" "VM_CLASSES_SLOW=${slow% }" "$prefix.new"
