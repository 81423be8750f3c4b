#!/usr/bin/env bash
# Yosys elaboration check of one build
set -u
name=$1
lanes=$2
shift 2
dir=${ELAB_DIR:-build/elab}
top=${ELAB_TOP:-zr_top}
log=$dir/$name.log
nets=$dir/$name.latch_nets
latches='t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_DLATCHSR_* t:$_SR_*'

command -v yosys >/dev/null || { echo "elab-$name: yosys not found"; exit 1; }
mkdir -p "$dir"
echo "elab-$name: yosys on $top at $lanes lanes $*"

# Flatten through read_slang, lower the processes and check the netlist.
# The latches are counted and their nets listed ahead of check -assert, so
# that a failing build reports every kind of problem at once.
rm -f "$nets"
yosys -q -l "$log" -p "read_slang ${ELAB_SLANG_ARGS:-} -DZR_CFG_LANES=$lanes $* -f rtl/zr_top.f --top $top;
  hierarchy -check -top $top; proc;
  select -set latches $latches; select -count @latches;
  tee -q -o $nets select -list @latches %co:+[Q] @latches %d;
  check -nolatches -assert; select -assert-none @latches" >/dev/null 2>&1
status=$?

# Read the figures back from the log
latch_count=$(sed -n 's/^\([0-9][0-9]*\) objects\.$/\1/p' "$log" | head -1)
problems=$(sed -n 's/^Found and reported \([0-9][0-9]*\) problems\.$/\1/p' "$log" | head -1)
usage=$(sed -n 's/^End of script\..*\(time: .*\)$/\1/p' "$log")
echo "elab-$name: ${latch_count:-no count of} latch cells, ${problems:-no count of} problems of check"

# Pass only on a clean run with both counts at zero
if [ "$status" -ne 0 ] || [ "${latch_count:-x}" != 0 ] || [ "${problems:-x}" != 0 ] || [ -z "$usage" ]; then
  if [ "${latch_count:-0}" != 0 ]; then
    echo "elab-$name: nets driven by latches"
    head -20 "$nets"
  fi
  grep -E -A8 '^(Warning|ERROR)' "$log" | grep -v 'is a latch of type' | head -60
  echo "elab-$name: FAILED, see $log"
  exit 1
fi
echo "elab-$name: clean, $usage"
