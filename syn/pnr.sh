#!/usr/bin/env bash
# Reduced-size layout on ASAP7
set -euo pipefail
cd "$(dirname "$0")/.."

root=$PWD
work=$root/build/pnr
cores=${NUM_CORES:-2}
variant=reduced

# Reduced size
# The full build is far past the 40,000 cells the flow lays out in reasonable
# time. The register file alone is about 20,500 cells at its smallest legal
# size (128 registers of 32 bits in flops), so the rest of the block is cut
# to its smallest legal size too. Port classes are given in decimal because
# the flow's quoting breaks on an octal literal (43 is 6'o53).
params="THREADS 2 PREGS 128 BANKS 4 READ_PORTS 1 WRITE_PORTS 1 ISSUE_WIDTH 2 DATA_BITS 32"
params+=" IQ_ENTRIES 8 IQ_THREAD_CAP 8 PORT_CLASSES 43 ROB_BITS 4 OP_BITS 4 LAT_MUL 2 LAT_LOAD 3"
params+=" GUARD_WAIT 16"

# Check the tools
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
for tool in yosys openroad iverilog vvp python3; do
  command -v $tool >/dev/null || { echo "pnr: error: $tool is not on PATH" >&2; exit 1; }
done

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PYR_ROOT="$root"
  DESIGN_NAME=pyr_top DESIGN_NICKNAME=pyr_top FLOW_VARIANT=$variant NUM_CORES="$cores"
  VERILOG_TOP_PARAMS="$params")
corners=$("${flow[@]}" -s print-CORNERS 2>/dev/null | sed -n 's/^CORNERS: //p')
[ -n "$corners" ] || { echo "pnr: error: no CORNERS in the flow configuration" >&2; exit 1; }
results=$work/results/asap7/pyr_top/$variant
reports=$work/reports/asap7/pyr_top/$variant
logs=$work/logs/asap7/pyr_top/$variant

# Run one flow step and stop on its failure
run_flow() {
  local step=$1
  shift
  local start=$SECONDS
  echo "pnr: $step"
  if ! (cd "$work" && TMPDIR=/tmp YOSYS_MAX_THREADS=$cores "${flow[@]}" "$@" > "$step.log" 2>&1); then
    tail -20 "$work/$step.log" >&2
    echo "pnr: error: $step failed, see $work/$step.log" >&2
    exit 1
  fi
  echo "pnr: $step took $(( (SECONDS - start) / 60 )) min"
}

echo "pnr: reduced build $params on $cores cores in $work"
rm -rf "$work"
mkdir -p "$work"

run_flow synth synth

# Check the synthesized netlist at gate level
gate_status=0
bash syn/gate/run_gate.sh "$results/1_2_yosys.v" "$params" "$work/gate" || gate_status=$?

run_flow route route
run_flow report run RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=pyr_layout_report

# Summarize
python3 syn/pnr_summary.py --stat "$reports/synth_stat.txt" --layout "$reports/pyr_layout.txt" \
  --drc "$reports/5_route_drc.rpt" --route-log "$logs/5_2_route.log" --corners $corners |
  tee "$work/summary.txt"

if [ $gate_status -ne 0 ]; then
  echo "pnr: error: the gate-level checks failed, see $work/gate" >&2
  exit 1
fi
