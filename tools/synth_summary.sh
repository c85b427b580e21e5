#!/usr/bin/env bash
# timing verdict, worst paths and check share of one synthesis run: synth_summary.sh DIR N
set -uo pipefail
dir=$1
size=$2
log=$dir.log
sdc=syn/mnt_top.sdc
status=0
[ -f "$log" ] || { echo "timing N=$size: no synthesis log at $log"; exit 1; }

# the clock must be met at every size, at the period of the constraints
period=$(tclsh tools/sdc_commands.tcl "$sdc" | sed -n 's/^create_clock .*-period \([0-9][0-9.]*\) .*/\1/p')
result=$(grep "\\[FLOW-040\\]" "$log")
if [ "$(wc -w <<< "$period")" -ne 1 ]; then
  verdict="no single clock period in $sdc"
elif [ "$(grep -c "\\[FLOW-040\\]" "$log")" -ne 1 ]; then
  verdict="the log has no single result line"
elif grep -q "missed" <<< "$result"; then
  verdict=missed
elif [[ $result =~ the\ clock\ of\ ([0-9][0-9.]*)\ ps\ is\ met ]]; then
  if awk -v found="${BASH_REMATCH[1]}" -v period="$period" 'BEGIN { exit !(found == period) }'; then
    verdict=met
  else
    verdict="met at ${BASH_REMATCH[1]} ps, not at the $period ps of $sdc"
  fi
else
  verdict="the result line gives no timing"
fi
echo "timing N=$size: $verdict"
[ "$verdict" = met ] || status=1

# every constraint line is read, and the clock is within reach
if grep -q "\\[SDC-002\\]" "$log"; then
  grep "\\[SDC-002\\]" "$log" | sed 's/^Warning: \[SDC-002\] /dropped constraint: /'
  status=1
fi
if grep -q "\\[FLOW-042\\]" "$log"; then
  grep "\\[FLOW-042\\]" "$log" | sed 's/^Note: \[FLOW-042\] /clock out of reach: /'
  status=1
fi

sed -n 's/^Note: \[FLOW-040\] /result: /p' "$log"
sed -n 's/^Note: \[FLOW-046\] /latest path: /p' "$log"
cells=$(sed -n 's/^Note: \[FLOW-040\] \([0-9]*\) cells,.*/\1/p' "$log")
if [ "$(wc -w <<< "$cells")" -ne 1 ]; then
  echo "synthesis result line gives no cell count"
  status=1
elif ! python3 tools/cell_share.py "$dir/cells.rpt" syn/check_modules.txt mnt_top "$size" "$cells"; then
  status=1
fi
exit $status
