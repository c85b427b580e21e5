#!/usr/bin/env bash
# equivalence of the routed mnt_top with its RTL: equiv_top.sh N DIR ROUTED.v
set -uo pipefail
size=$1
dir=$2
routed=$3
name=mnt_top_n$size
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
macros="fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46"

# the synchronizer's flop drives the clears, and eqcheck's control rule finds no partner of its
# own for it in the reference, so the rule is off and a structural check of every clock, clear
# and set pin takes its place
python3 tools/pnr/check_controls.py "$routed" > "$dir/controls.txt" 2>&1
cat "$dir/controls.txt"
grep -q "^controls: PASS" "$dir/controls.txt" || exit 1

# inputs one folder below the job, libraries unpacked
eq=$dir/eq
rm -rf "$eq"
mkdir -p "$eq/in"
cp "$routed" "$eq/in/routed.v"
libs=()
for file in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib; do
  base=$(basename "$file" .gz)
  if [[ $file == *.gz ]]; then gunzip -c "$file" > "$eq/in/$base"; else cp "$file" "$eq/in/$base"; fi
  libs+=("in/$base")
done
for macro in $macros; do
  cp "$lib_dir/$macro.lib" "$eq/in/$macro.lib"
  libs+=("in/$macro.lib")
done
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$eq/$lib")
done
sources=$(grep '^rtl/.*\.v$' rtl/mnt_top.f)
/usr/bin/time -v -o "$dir/time_reference.txt" gatesyn ref --top mnt_top "${lib_args[@]}" -I rtl/include \
  -D MNT_MACROS=1 -G N="$size" --findings "$eq/in/ref.findings" -o "$eq/in/ref.v" $sources \
  > "$eq/ref.log" 2>&1 || {
  echo "$name: reference not written, see $eq/ref.log"
  exit 1
}
wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$dir/time_reference.txt")
memory=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$dir/time_reference.txt")
echo "reference $wall $memory" >> "$dir/times.txt"
cp -r "$dir/synth/stages" "$eq/in/stages"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: 'mnt_top'"
  echo "verilog_design2_top: 'mnt_top'"
  printf "liberty_files: ["
  printf "'%s', " "${libs[@]}" | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "controls: plain"
  echo "control_rule: off"
  echo "hints: ['in/stages']"
  echo "threads: ${PNR_CORES:-4}"
  echo "budget_wall_s: ${PNR_EQ_BUDGET:-7200}"
  echo "log_file: 'eq.log'"
  echo "report_json: 'eq.json'"
} > "$eq/job.yaml"
(cd "$eq" && /usr/bin/time -v -o ../time_equivalence.txt eqcheck --config job.yaml > eqcheck.out 2>&1)
code=$?
echo "$code" > "$eq/exit.txt"
wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$dir/time_equivalence.txt")
memory=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$dir/time_equivalence.txt")
echo "equivalence $wall $memory" >> "$dir/times.txt"
if [ $code -eq 0 ]; then
  echo "$name: equivalence proved ($wall, peak $((memory / 1024)) MiB)"
else
  echo "$name: equivalence not proved, exit $code, see $eq/eqcheck.out"
  exit 1
fi
