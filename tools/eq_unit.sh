#!/usr/bin/env bash
# Prove a routed unit equal to its RTL
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: eq_unit.sh UNIT NETLIST WORK_DIR RTL_FILE..." >&2
  exit 1
fi

unit=$1
netlist=$2
work=$3
shift 3
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$flow_home/platforms/asap7/lib/NLDM

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
gatesyn ref --top "$unit" -o "$work/in/ref.v" --findings "$work/in/ref.found" "$@" > "$work/ref.log" 2>&1
cp "$netlist" "$work/in/net.v"

# The slow-corner cells, unpacked
libs=()
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz; do
  gunzip -c "$lib" > "$work/in/$(basename "$lib" .gz)"
  libs+=("'in/$(basename "$lib" .gz)'")
done
cp "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib "$work/in/"
libs+=("'in/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib'")

# The job keeps golden_x free, so an x of the reference never lets a difference pass;
# a reference that was not written stops the run
if grep -q '^stop' "$work/in/ref.found"; then
  echo "eq $unit: no reference written" >&2
  grep '^stop' "$work/in/ref.found" >&2
  exit 1
fi

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$unit'
verilog_design2_top: '$unit'
liberty_files: [$(IFS=,; echo "${libs[*]}")]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: ${EQ_BUDGET_S:-1800}
threads: ${EQ_THREADS:-2}
JOB

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
tail -n 5 run.log
if [ "$status" -ne 0 ]; then
  echo "eq $unit: not proved (exit $status)"
  exit 1
fi
echo "eq $unit: proved"
