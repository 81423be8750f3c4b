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
# coroutine of about 400,000 lines that runs once per test, and optimizing it
# would cost more build time than the runs gain. Verilator keeps a file that
# large out of the file groups, so a group is never moved.
fast=""
slow=$(classes VM_CLASSES_SLOW | tr '\n' ' ')
for class in $(classes VM_CLASSES_FAST); do
  if grep -q "^VlCoroutine [A-Za-z0-9_]*_eval_initial__TOP__zr_tb_top__Vtiming" "$dir/$class.cpp"; then
    echo "tb: compiling $class with the slow files"
    slow="$slow $class"
  else
    fast="$fast $class"
  fi
done

exec make --no-print-directory -C "$dir" -f "$prefix.mk" -j "$jobs" "$@" \
  "VM_CLASSES_FAST=${fast# }" "VM_CLASSES_SLOW=${slow% }" "$prefix.new"
