#!/usr/bin/env bash
# Prove a netlist equal to its RTL, or a routed netlist equal to the synthesized one
set -euo pipefail

usage() {
  echo "usage: eq.sh rtl TOP NETLIST STAGES_DIR WORK_DIR RTL_FILE..." >&2
  echo "       eq.sh netlist TOP GOLDEN_NETLIST NETLIST WORK_DIR" >&2
  exit 1
}
[ $# -ge 5 ] || usage
mode=$1
top=$2
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$flow_home/platforms/asap7/lib/NLDM

# eqcheck refuses inputs in its working folder and paths through links
case $mode in
  rtl)
    [ $# -ge 6 ] || usage
    netlist=$3
    stages=$4
    work=$5
    shift 5
    rm -rf "$work"
    mkdir -p "$work/in"
    work=$(realpath "$work")
    gatesyn ref --top "$top" -o "$work/in/golden.v" --findings "$work/in/golden.found" "$@" \
      > "$work/ref.log" 2>&1
    if grep -q '^stop' "$work/in/golden.found"; then
      echo "eq $top: no reference written" >&2
      exit 1
    fi
    cp -r "$stages" "$work/in/stages"
    golden="['in/golden.v', 'in/golden.v.boxes']"
    candidate="['in/net.v', 'in/golden.v.boxes']"
    extra="coarse_cells: true
hints: ['in/stages']"
    ;;
  netlist)
    [ $# -eq 5 ] || usage
    golden_netlist=$3
    netlist=$4
    work=$5
    rm -rf "$work"
    mkdir -p "$work/in"
    work=$(realpath "$work")
    cp "$golden_netlist" "$work/in/golden.v"
    golden="['in/golden.v']"
    candidate="['in/net.v']"
    extra=""
    ;;
  *)
    usage
    ;;
esac
cp "$netlist" "$work/in/net.v"

# The slow-corner cells, unpacked
libs=()
for lib in "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz; do
  gunzip -c "$lib" > "$work/in/$(basename "$lib" .gz)"
  libs+=("'in/$(basename "$lib" .gz)'")
done
cp "$lib_dir"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib "$work/in/"
libs+=("'in/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib'")

# golden_x stays free, so an x of the reference never lets a difference pass
cat > "$work/job.yaml" <<JOB
input_paths:
  - $golden
  - $candidate
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${libs[*]}")]
mode: replace
golden_x: free
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
$extra
report_json: 'report.json'
log_file: 'eq.log'
budget_wall_s: ${EQ_BUDGET_S:-3600}
threads: ${EQ_THREADS:-4}
JOB

cd "$work"
status=0
eqcheck --config job.yaml > run.log 2>&1 || status=$?
grep 'Verdict' run.log || tail -n 3 run.log
if [ "$status" -ne 0 ]; then
  echo "eq $top: not proved (exit $status)"
  exit 1
fi
echo "eq $top: proved"
