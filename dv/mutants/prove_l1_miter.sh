#!/usr/bin/env bash
# Prove a trigger-unit mutant equivalent with a sequential miter: prove_l1_miter.sh ID
set -u
id=$1
table=dv/mutants/mutants.tsv
work=${BUILD:-build}/equiv/$id
rm -rf "$work"
mkdir -p "$work/gate"
work=$(cd "$work" && pwd)

# Build the mutated copy of the unit, its modules renamed beside the gold ones
IFS=$'\t' read -r _ _ _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
case $file in
  rtl/l1/*.v) ;;
  *) echo "[equiv] mutant $id: $file is not a trigger-unit file"; exit 1 ;;
esac
echo "[equiv] mutant $id: building the gold and mutated trigger unit"
units="ak_l1_queue ak_l1_expiry ak_l1_reader ak_l1"
for unit in $units; do
  cp "rtl/l1/$unit.v" "$work/gate/$unit.v"
done
python3 dv/mutants/apply.py "$file" "$line" "$old" "$new" "$work/gate/$(basename "$file")" || exit 1
for unit in $units; do
  sed -i -E 's/\b(ak_l1|ak_l1_reader|ak_l1_queue|ak_l1_expiry)\b/\1_mut/g' "$work/gate/$unit.v"
  if ! grep -q "^module ${unit}_mut " "$work/gate/$unit.v"; then
    echo "[equiv] mutant $id: renaming $unit in the mutated copy failed"
    exit 1
  fi
done

# Run k-induction on the miter, with the shared library modules read once
# The readout FIFOs are mapped to registers because the solver closes the
# induction step far sooner on registers than on arrays.
gold_files=$(for unit in $units; do printf '%s ' "$PWD/rtl/l1/$unit.v"; done)
gate_files=$(for unit in $units; do printf '%s ' "$work/gate/$unit.v"; done)
cat >"$work/miter.sby" <<SBY
[options]
mode prove
depth 1
timeout 1800

[engines]
smtbmc bitwuzla

[script]
read_slang -I$PWD/rtl/include $PWD/rtl/common/ak_fifo.v $PWD/rtl/common/ak_crc32.v $gold_files $gate_files $PWD/dv/mutants/ak_l1_miter.sv --top ak_l1_miter
prep -top ak_l1_miter
memory_map
opt -fast
SBY
# Hold every solver to 10 minutes of processor time, whatever the load on the machine
echo "[equiv] mutant $id: k-induction on ak_l1_miter, at most 600 s of processor time per solver"
(cd "$work" && ulimit -t 600 && TMPDIR=/tmp sby -f miter.sby >sby.log 2>&1)
status=$?
if [ $status -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work/sby.log"; then
  echo "[equiv] mutant $id: proved equivalent"
else
  grep -E "summary|DONE|Assert failed|failed assertion" "$work/sby.log" | tail -n 12
  echo "[equiv] mutant $id: NOT proved (see $work/sby.log)"
  exit 1
fi
