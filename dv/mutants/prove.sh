#!/usr/bin/env bash
# Prove a mutant row equivalent with eqy, module by module
set -u
cd "$(dirname "$0")/../.."
id=${1:?usage: prove.sh ID LANES MODULE...}
lanes=${2:?usage: prove.sh ID LANES MODULE...}
shift 2
tops=("$@")
table=dv/mutants/mutants.txt

# Find the row
row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
if [ -z "$row" ] || [ "${#tops[@]}" -eq 0 ]; then
  echo "mutant-eqy-$id: no such row or no module given"
  echo "TEST FAIL: mutant-eqy-$id"
  exit 1
fi
IFS=$'\t' read -r _ _ _ file operator _ old new <<<"$row"
echo "mutant-eqy-$id: $operator in $file against the product, at ${lanes//+/ and } lanes"

# Copy the RTL and apply the fault by its exact old text
work=$(mktemp -d "${TMPDIR:-/tmp}/zr-eqy-$id.XXXXXX")
trap "${MUTANT_KEEP:+:} rm -rf \"$work\"" EXIT
mkdir -p "$work/gold" "$work/gate"
cp -r rtl "$work/gold/"
cp -r rtl "$work/gate/"
if ! OLD="$old" NEW="$new" python3 dv/mutants/apply.py "$work/gate/$file"; then
  echo "TEST FAIL: mutant-eqy-$id could not be applied"
  exit 1
fi

# Prove each module that holds the faulty line at each lane count (4+8
# gives two), every partition must pass
failed=0
for count in ${lanes//+/ }; do for spec in "${tops[@]}"; do
  # Prove each net as one partition with its bits joined (module=join),
  # which keeps the cut points and saves a solver run for every bit
  collect=""
  if [ "${spec%=join}" != "$spec" ]; then
    spec=${spec%=join}
    collect="[collect *]"$'\n'"join *"
  fi

  # Split off the nets to leave unmatched (module/pattern+pattern). Such a
  # module is flattened, so that only the nets outside the patterns are cut.
  top=${spec%%/*}
  flat=""
  match=""
  if [ "$spec" != "$top" ]; then
    flat="flatten"
    match="[match *]"
    for pattern in $(tr '+' ' ' <<<"${spec#*/}"); do
      match+=$'\n'"gold-nomatch *$pattern*"$'\n'"gate-nomatch *$pattern*"
    done
  fi
  src=$(find rtl -name "$top.v" | head -1)
  if [ -z "$src" ]; then
    echo "mutant-eqy-$id: no file for $top"
    failed=1
    continue
  fi

  # Take the module and the modules it instantiates from the same folder
  files=$(ls "$(dirname "$src")"/*.v rtl/common/*.v | tr '\n' ' ')
  for side in gold gate; do
    echo "read_verilog -DZR_CFG_LANES=$count -I$work/$side/rtl/include $(for f in $files; do echo -n "$work/$side/$f "; done)"
  done >"$work/read.txt"
  cat >"$work/$top.eqy" <<EOF
[gold]
$(sed -n 1p "$work/read.txt")
prep -top $top
$flat

[gate]
$(sed -n 2p "$work/read.txt")
prep -top $top
$flat

$match

$collect

[strategy sby]
use sby
depth 10
engine smtbmc yices
EOF
  # Prove with sby, whose registers start at any defined value. The sat
  # strategy of eqy starts the product registers undefined, and its miter
  # accepts any value of the copy where the product is undefined, so it passed
  # partitions that differ.
  echo "mutant-eqy-$id: proving $top at $count lanes"
  log="$work/eqy-$top.log"
  if (cd "$work" && timeout 1200 eqy -j "${NPROC:-2}" -f -d "eqy-$top" "$top.eqy" >"eqy-$top.log" 2>&1) \
      && grep -q "Successfully proved designs equivalent" "$log"; then
    echo "mutant-eqy-$id: $top equivalent at $count lanes"
  else
    tail -15 "$log"
    echo "mutant-eqy-$id: $top not proved at $count lanes"
    failed=1
  fi

  # Report the partitions and the times of eqy
  echo "mutant-eqy-$id: $(grep -c "Proved equivalence of partition" "$log") partitions proved," \
    "$(grep -c "Could not prove equivalence of partition" "$log") not"
  grep -o "Elapsed .*" "$log" | sed "s/^/mutant-eqy-$id: /"
  mkdir -p build/mutants
  name="eqy-$id-$top"
  [ "$count" = "$lanes" ] || name+="-l$count"
  cp "$log" "build/mutants/$name.log"
done; done

if [ "$failed" -ne 0 ]; then
  echo "TEST FAIL: mutant-eqy-$id"
  exit 1
fi
echo "TEST PASS: mutant-eqy-$id equivalent in ${tops[*]%=join} at ${lanes//+/ and } lanes"
