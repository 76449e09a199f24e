#!/usr/bin/env bash
# Layout on ASAP7
set -euo pipefail
cd "$(dirname "$0")/.."

if [ $# -gt 1 ]; then
  echo "usage: [BLOCK=regfile|rename] syn/pnr.sh [UNIT]" >&2
  exit 2
fi
unit=${1:-}
block=${BLOCK:-}
root=$PWD
cores=${NUM_CORES:-2}

# Pick the block, its file list and its constraints
script=pnr
source syn/block.sh
top=${unit:-$block_top}
period=$(sed -n 's/^set clk_period \([0-9]*\)$/\1/p' $block_sdc)

# Reduced size of the register file
# The full build is far past the 40,000 cells the flow lays out in reasonable
# time. The banks alone are about 21,000 cells at their smallest legal size
# (128 registers of 32 bits in flops), so the rest of the block is cut to its
# smallest legal size too. Two threads are kept for the flush and the
# per-thread logic, and ROB_BITS stays at 3 for the gate-level program. The
# multiply has a port of its own (port 0) at latency 1, so that its
# select-cycle broadcast is laid out and run at gate level, and ALU and loads
# share port 1. Port classes are given in decimal because the flow's quoting
# breaks on an octal literal (42 is 6'o52).
params="THREADS 2 PREGS 128 BANKS 4 READ_PORTS 1 WRITE_PORTS 1 ISSUE_WIDTH 2 DATA_BITS 32"
params+=" IQ_ENTRIES 8 IQ_THREAD_CAP 8 PORT_CLASSES 42 ROB_BITS 3 OP_BITS 1 LAT_MUL 1 LAT_LOAD 3"
params+=" GUARD_KILLS 1 GUARD_WAIT 16"
variant=reduced
sdc=$root/$block_sdc
work=$root/build/pnr/$top

# Reduced size of the rename engine
# The full build is about 280,000 cells. Two threads keep the per-thread
# flush, the alternating groups and the wait for the recovery push lanes, two
# checkpoints keep both restore sources, and width 4 keeps the dependence and
# rank logic of a wide group, which gives about 33,000 cells.
pins=""
if [ -z "$unit" ] && [ "$top" = pyr_rename ]; then
  params="THREADS 2 AREGS 16 PREGS 128 WIDTH 4 ROB_BITS 5 CKPTS 2 WR_LANES 4 OP_BITS 4"
  pins=$root/syn/rename_pins.tcl
fi

# Default size of one unit
# A unit is laid out at the full default parameters. The flow takes one SDC
# file, so the block constraints and the unit budgets are joined into one.
if [ -n "$unit" ]; then
  params=""
  variant=base
  sdc=$work/$unit.sdc
fi

# Check the tools and the unit
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
for tool in yosys openroad iverilog vvp python3; do
  command -v $tool >/dev/null || { echo "pnr: error: $tool is not on PATH" >&2; exit 1; }
done
[ -n "$period" ] || { echo "pnr: error: no clk_period in $block_sdc" >&2; exit 1; }
if ! grep -q "^module $top\b" rtl/*.v; then
  echo "pnr: error: no module $top in rtl/" >&2
  exit 1
fi

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PYR_ROOT="$root"
  PYR_FILE_LIST="$file_list" DESIGN_NAME="$top" DESIGN_NICKNAME="$top" FLOW_VARIANT=$variant NUM_CORES="$cores"
  VERILOG_TOP_PARAMS="$params" SDC_FILE="$sdc")
if [ -n "$pins" ]; then
  flow+=(IO_CONSTRAINTS="$pins")
fi
corners=$("${flow[@]}" -s print-CORNERS 2>/dev/null | sed -n 's/^CORNERS: //p')
[ -n "$corners" ] || { echo "pnr: error: no CORNERS in the flow configuration" >&2; exit 1; }
results=$work/results/asap7/$top/$variant
reports=$work/reports/asap7/$top/$variant
logs=$work/logs/asap7/$top/$variant

# Run one flow step and stop on its failure
run_flow() {
  local step=$1
  shift
  local start=$SECONDS
  echo "pnr $top: $step"
  if ! (cd "$work" && TMPDIR=/tmp YOSYS_MAX_THREADS=$cores "${flow[@]}" "$@" > "$step.log" 2>&1); then
    tail -20 "$work/$step.log" >&2
    echo "pnr $top: error: $step failed, see $work/$step.log" >&2
    exit 1
  fi
  echo "pnr $top: $step took $(( (SECONDS - start) / 60 )) min"
}

if [ -n "$params" ]; then
  echo "pnr $top: reduced build $params on $cores cores in $work"
else
  echo "pnr $top: default parameters on $cores cores in $work"
fi
rm -rf "$work"
mkdir -p "$work"
[ -n "$unit" ] && cat $block_sdc $unit_sdc > "$sdc"

run_flow synth synth

# Check the synthesized netlist of either block at gate level
gate_status=0
if [ -z "$unit" ]; then
  bash syn/gate/run_gate.sh "$top" "$results/1_2_yosys.v" "$params" "$work/gate" || gate_status=$?
fi

run_flow route route
run_flow report run RUN_SCRIPT="$root/syn/pnr_report.tcl" RUN_LOG_NAME_STEM=pyr_layout_report

# Summarize
python3 syn/pnr_summary.py --top "$top" --stat "$reports/synth_stat.txt" \
  --layout "$reports/pyr_layout.txt" --drc "$reports/5_route_drc.rpt" \
  --route-log "$logs/5_2_route.log" --corners $corners --period $period |
  tee "$work/summary.txt"

if [ $gate_status -ne 0 ]; then
  echo "pnr $top: error: the gate-level checks failed, see $work/gate" >&2
  exit 1
fi
