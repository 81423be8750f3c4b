#!/usr/bin/env bash
# Prove that the compressor trees of zr_mimo_dot keep their sum
set -u
cd "$(dirname "$0")/../.."
id=${1:?usage: prove_tree_sum.sh ID [FILE OLD NEW]}
table=dv/mutants/mutants.txt
jobs=${NPROC:-2}
limit=${TREE_SUM_TIMEOUT:-600}
out=build/mutants
mkdir -p "$out"

# Keep each run on one core, so that two runs share two cores
export YOSYS_MAX_THREADS=1

# Take the fault from the row, or from the arguments for a harness check
if [ $# -ge 4 ]; then
  file=$2
  old=$3
  new=$4
  operator="given fault"
else
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "mutant-sum-$id: no such row in $table"
    echo "TEST FAIL: mutant-sum-$id"
    exit 1
  fi
  IFS=$'\t' read -r _ _ _ file operator _ old new <<<"$row"
fi
echo "mutant-sum-$id: $operator in $file, trees of zr_mimo_dot in the product and the copy"

# Copy the RTL and apply the fault by its exact old text
work=$(mktemp -d "${TMPDIR:-/tmp}/zr-sum-$id.XXXXXX")
trap 'rm -rf "$work"' EXIT
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"
if ! OLD="$old" NEW="$new" python3 dv/mutants/apply.py "$work/gate/$file"; then
  echo "TEST FAIL: mutant-sum-$id could not be applied"
  exit 1
fi

# One tap table and filter pair for each accumulator width: 32, 33 and 34.
# A harness check may narrow the sides and tables.
sides=${TREE_SUM_SIDES:-gold gate}
tables=${TREE_SUM_TABLES:-prod test ref}
configs=()
for name in $tables; do
  case $name in
    prod) configs+=("prod:0:") ;;
    test) configs+=("test:0:-DZR_CFG_TAPS_TEST") ;;
    ref) configs+=("ref:0:-DZR_CFG_TAPS_REF") ;;
    *)
      echo "mutant-sum-$id: no tap table $name"
      echo "TEST FAIL: mutant-sum-$id"
      exit 1
      ;;
  esac
done
harness=$PWD/dv/mutants/zr_mimo_tree_sum.sv

# Name lemma N of the harness
lemma_name() {
  local index=$1
  if [ "$index" -eq 0 ]; then
    echo "shape"
  elif [ "$index" -le 42 ]; then
    echo "group $(((index - 1) / 6)) level $(((index - 1) % 6 + 1))"
  elif [ "$index" -le 50 ]; then
    echo "tree level $((index - 42))"
  else
    echo "final adder"
  fi
}

# Prove every lemma of one side and table
prove() {
  local side=$1 name=$2 pair=$3 define=$4
  local tag="$side-$name"
  local dir="$work/$side/rtl"
  local log="$out/sum-$id-$tag.log"
  cat >"$work/$tag.ys" <<EOF
read_slang --threads 1 -DZR_CFG_LANES=4 $define -I $dir/include $dir/mimo/zr_mimo_group.v $dir/mimo/zr_mimo_dot.v $harness --top zr_mimo_tree_sum -G FILT_PAIR=$pair
hierarchy -top zr_mimo_tree_sum
proc
flatten
# Cut level 0 of every tree, 7 groups of 48 terms and the 36 inputs of the
# last tree, so that the lemmas hold for any product and any constant
cutpoint w:u_dot.g_group*.u_group.g_level?0?.g_node*.value w:u_dot.g_level?0?.g_node*.value
select -assert-count 372 t:\$anyseq
opt_clean
techmap
opt -fast
aigmap
opt_clean
write_aiger -zinit $work/$tag.aig
EOF
  if ! timeout "$limit" yosys -q -l "$log" "$work/$tag.ys" >/dev/null 2>&1; then
    echo "mutant-sum-$id: $tag did not elaborate, see $log"
    return 1
  fi

  # Sweep with SAT, then prove that no lemma output can be 1
  timeout "$limit" yosys-abc -c "read_aiger $work/$tag.aig; strash; &get; &fraig; &put; write_aiger $work/$tag-swept.aig; iprove" \
    >"$log.abc" 2>&1
  cat "$log.abc" >>"$log"
  verdict=$(grep -m1 -E "SATISFIABLE|UNDECIDED|rror" "$log.abc")
  rm -f "$log.abc"
  # Require all 52 lemma outputs to be swept to the constant 0 as well
  local outputs=0 proved=0 index=0 literal
  if [ -f "$work/$tag-swept.aig" ]; then
    read -r _ _ _ _ outputs _ < <(head -1 "$work/$tag-swept.aig")
    while read -r literal; do
      if [ "$literal" = "0" ]; then
        proved=$((proved + 1))
      else
        echo "mutant-sum-$id: $tag lemma $index ($(lemma_name "$index")) not proved"
      fi
      index=$((index + 1))
    done < <(head -n $((outputs + 1)) "$work/$tag-swept.aig" | tail -n "$outputs")
  fi
  if [[ "$verdict" == UNSATISFIABLE* ]] && [ "$outputs" -eq 52 ] && [ "$proved" -eq 52 ]; then
    echo "mutant-sum-$id: $tag every lemma holds (52 of 52)"
    return 0
  fi
  echo "mutant-sum-$id: $tag abc: ${verdict:-no verdict}, $proved of $outputs lemmas proved"
  return 1
}

# Run the sides and tables, two at a time
for side in $sides; do
  for config in "${configs[@]}"; do
    IFS=: read -r name pair define <<<"$config"
    echo "mutant-sum-$id: proving $side with the $name table, filter pair $pair"
    (
      prove "$side" "$name" "$pair" "$define"
      echo $? >"$work/$side-$name.status"
    ) &
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
      wait -n
    done
  done
done
wait

# Every run must have reported a proof
failed=0
for side in $sides; do
  for config in "${configs[@]}"; do
    name=${config%%:*}
    if [ "$(cat "$work/$side-$name.status" 2>/dev/null)" != "0" ]; then
      failed=1
    fi
  done
done

if [ "$failed" -ne 0 ]; then
  echo "TEST FAIL: mutant-sum-$id"
  exit 1
fi
echo "TEST PASS: mutant-sum-$id, the trees keep their sum in the product and the copy"
