#!/usr/bin/env bash
# timing figure, worst paths and check share of one synthesis run: synth_summary.sh DIR N
set -euo pipefail
dir=$1
size=$2
log=$dir.log
grep -q "\\[FLOW-040\\]" "$log" || { echo "synthesis log has no result line"; exit 1; }
grep "\\[FLOW-040\\]" "$log" | sed 's/^Note: \[FLOW-040\] /result: /'
grep "\\[FLOW-046\\]" "$log" | sed 's/^Note: \[FLOW-046\] /latest path: /'
cells=$(grep "^Note: \\[FLOW-040\\] [0-9]* cells," "$log" | sed 's/^Note: \[FLOW-040\] \([0-9]*\) cells,.*/\1/')
[ -n "$cells" ] || { echo "synthesis result line gives no cell count"; exit 1; }
python3 tools/cell_share.py "$dir/cells.rpt" syn/check_modules.txt mnt_top "$size" "$cells"

# the clock must be met at every size
result=$(grep "\\[FLOW-040\\]" "$log")
if grep -q "is met" <<< "$result"; then
  echo "timing N=$size: met"
elif grep -q "is missed by" <<< "$result"; then
  echo "timing N=$size: missed"
  exit 1
else
  echo "timing N=$size: the result line gives no timing"
  exit 1
fi
