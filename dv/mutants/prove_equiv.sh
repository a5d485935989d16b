#!/usr/bin/env bash
# Prove a surviving mutant equivalent with eqy: prove_equiv.sh ID TOP OTHER_FILES BLACKBOXES
set -u
id=$1 top=$2 others=$3 boxes=$4
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/equiv/$id
rm -rf "$work"
mkdir -p "$work"

# Build the gold and the mutated copy of the file
IFS=$'\t' read -r _ _ _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
cp "$file" "$work/gold.v"
python3 dv/mutants/apply.py "$work/gold.v" "$line" "$old" "$new" "$work/gate.v" || exit 1
others_abs=$(for f in $others; do printf '%s ' "$PWD/$f"; done)

# Compare them with the other modules of the unit as black boxes
# An out-of-range select reads as zero, as it does in simulation.
for side in gold gate; do
  cat >>"$work/m.eqy" <<EQY
[$side]
read_slang -I$PWD/rtl/include $side.v $others_abs --top $top
blackbox $boxes
prep -top $top
memory_map
opt -full
setundef -zero

EQY
done
cat >>"$work/m.eqy" <<'EQY'
[strategy sat]
use sat
depth 5
EQY
echo "[equiv] mutant $id: eqy on $top"
if (cd "$work" && TMPDIR=/tmp eqy -f m.eqy >eqy.log 2>&1) && grep -q "Successfully proved designs equivalent" "$work/eqy.log"; then
  echo "[equiv] mutant $id: proved equivalent"
else
  echo "[equiv] mutant $id: NOT proved (see $work/eqy.log)"
  exit 1
fi
