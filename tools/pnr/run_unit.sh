#!/usr/bin/env bash
# synthesis, layout, report check and equivalence of one block:
# run_unit.sh NAME TOP BUILD_DIR NAME=VALUE..
set -uo pipefail
name=$1
top=$2
build=$3
shift 3
parameters=("$@")
root=$(pwd)
dir=$build/$name
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cores=${PNR_CORES:-4}
router=${PNR_ROUTER:-$(command -v laypnr)}
[ -x "$router" ] || { echo "$name: no router"; exit 1; }
macros="fakeram7_256x256 fakeram7_128x64 fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64 fakeregfile_32x46"

rm -rf "$dir"
mkdir -p "$dir"
status=0
SECONDS=0

stamp() {
  echo "$1 $SECONDS" >> "$dir/times.txt"
}

# synthesis
if ! gatesyn tools/pnr/synth_unit.tcl "$top" "$dir/synth" "${parameters[@]}" > "$dir/synth.log" 2>&1; then
  echo "$name: synthesis failed, see $dir/synth.log"
  exit 1
fi
stamp synth

# layout under the flow scripts, one make call so that no stage is redone
work=$dir/flow
make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
  UNIT="$name" UNIT_TOP="$top" UNIT_NETLIST="$dir/synth/$top.v" \
  WORK_HOME="$work" OPENROAD_EXE="$router" NUM_CORES="$cores" \
  finish > "$dir/flow.log" 2>&1 || status=1
stamp layout
python3 tools/pnr/check_unit.py "$name" "$work" "$dir/synth" > "$dir/check.txt" 2>&1 || status=1
cat "$dir/check.txt"

# equivalence of the routed netlist with the RTL, inputs one folder below the job
routed=$work/results/asap7/$name/base/6_final.v
eq=$dir/eq
mkdir -p "$eq/in"
if [ ! -f "$routed" ]; then
  echo "$name: no routed netlist, equivalence not run"
  exit 1
fi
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
ref_params=()
for word in "${parameters[@]}"; do
  ref_params+=(-G "$word")
done
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$eq/$lib")
done
sources=$(grep '^rtl/.*\.v$' rtl/mnt_top.f | grep -v '^rtl/top/')
gatesyn ref --top "$top" "${lib_args[@]}" -I rtl/include -D MNT_MACROS=1 "${ref_params[@]}" \
  --findings "$eq/in/ref.findings" -o "$eq/in/ref.v" $sources > "$eq/ref.log" 2>&1 || {
  echo "$name: reference not written, see $eq/ref.log"
  exit 1
}
cp -r "$dir/synth/stages" "$eq/in/stages"
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/routed.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  printf "liberty_files: ["
  printf "'%s', " "${libs[@]}" | sed 's/, $//'
  echo "]"
  echo "mode: replace"
  echo "golden_x: free"
  echo "coarse_cells: true"
  echo "clock: ['clk_i']"
  echo "hints: ['in/stages']"
  echo "budget_wall_s: ${PNR_EQ_BUDGET:-1800}"
  echo "log_file: 'eq.log'"
  echo "report_json: 'eq.json'"
} > "$eq/job.yaml"
(cd "$eq" && eqcheck --config job.yaml > eqcheck.out 2>&1)
code=$?
echo "$code" > "$eq/exit.txt"
stamp equivalence
if [ $code -eq 0 ]; then
  echo "$name: equivalence proved"
else
  echo "$name: equivalence not proved, exit $code, see $eq/eqcheck.out"
  status=1
fi
echo "$name: $(tr '\n' ' ' < "$dir/times.txt")"
exit $status
