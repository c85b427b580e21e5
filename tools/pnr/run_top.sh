#!/usr/bin/env bash
# synthesis, layout, report check and equivalence of mnt_top: run_top.sh N BUILD_DIR
set -uo pipefail
size=$1
build=$(realpath -m "$2")
root=$(pwd)
name=mnt_top_n$size
dir=$build/n$size
cores=${PNR_CORES:-4}
router=${PNR_ROUTER:-$(command -v laypnr)}

# an earlier run's results go first, so that a run that stops early leaves none behind
rm -rf "$dir"
[ -x "$router" ] || { echo "$name: no router"; exit 1; }
mkdir -p "$dir"
status=0

# wall time and peak memory of each step
timed() {
  local step=$1
  shift
  /usr/bin/time -v -o "$dir/time_$step.txt" "$@"
}

summary() {
  local step=$1
  local wall memory
  wall=$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' "$dir/time_$step.txt")
  memory=$(sed -n 's/.*Maximum resident set size (kbytes): //p' "$dir/time_$step.txt")
  echo "$step $wall $memory" >> "$dir/times.txt"
  echo "$name: $step took $wall, peak $((memory / 1024)) MiB"
}

# synthesis, units kept with their ports
if ! timed synth gatesyn tools/pnr/synth_top.tcl "$size" "$dir/synth" syn/pnr/mnt_top.sdc "$cores" \
  > "$dir/synth.log" 2>&1; then
  echo "$name: synthesis failed, see $dir/synth.log"
  exit 1
fi
summary synth

# layout under the flow scripts, one make call so that no stage is redone
work=$dir/flow
timed layout make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk" N="$size" \
  TOP_NETLIST="$dir/synth/mnt_top.v" WORK_HOME="$work" OPENROAD_EXE="$router" \
  NUM_CORES="$cores" finish > "$dir/flow.log" 2>&1 || status=1
summary layout
python3 tools/pnr/check_layout.py "$name" "$work" "$dir/synth.log" syn/pnr/mnt_top.sdc \
  > "$dir/check.txt" 2>&1 || status=1
cat "$dir/check.txt"

routed=$work/results/asap7/$name/base/6_final.v
if [ ! -f "$routed" ]; then
  echo "$name: no routed netlist, equivalence not run"
  exit 1
fi
tools/pnr/equiv_top.sh "$size" "$dir" "$routed" || status=1
exit $status
