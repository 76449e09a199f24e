#!/usr/bin/env bash
# Synthesis and slow-corner timing on ASAP7
set -euo pipefail
cd "$(dirname "$0")/.."

if [ $# -gt 1 ]; then
  echo "usage: [BLOCK=regfile|rename] syn/synth.sh [UNIT]" >&2
  exit 2
fi
unit=${1:-}
block=${BLOCK:-}
cores=${NUM_CORES:-2}
root=$PWD

# Pick the block, its file list and its constraints
script=synth
source syn/block.sh
top=${unit:-$block_top}
work=$root/build/synth/$top
period=$(sed -n 's/^set clk_period \([0-9]*\)$/\1/p' $block_sdc)

# Check the tools and the unit
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
for tool in yosys openroad sta python3; do
  command -v $tool >/dev/null || { echo "synth: error: $tool is not on PATH" >&2; exit 1; }
done
[ -n "$period" ] || { echo "synth: error: no clk_period in $block_sdc" >&2; exit 1; }
if ! grep -q "^module $top\b" rtl/*.v; then
  echo "synth: error: no module $top in rtl/" >&2
  exit 1
fi

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PYR_ROOT="$root"
  PYR_FILE_LIST="$file_list" SDC_FILE="$root/$block_sdc"
  DESIGN_NAME="$top" DESIGN_NICKNAME="$top" FLOW_VARIANT=base NUM_CORES="$cores")

# Synthesize at full default parameters
# A new run starts clean so that a changed RTL file is never missed.
echo "synth $top: OpenROAD flow synthesis in $work on $cores cores"
rm -rf "$work"
mkdir -p "$work"
start=$SECONDS
if ! (cd "$work" && TMPDIR=/tmp YOSYS_MAX_THREADS=$cores "${flow[@]}" synth > flow.log 2>&1); then
  tail -20 "$work/flow.log" >&2
  echo "synth $top: error: the flow failed, see $work/flow.log" >&2
  exit 1
fi
echo "synth $top: synthesis took $(( (SECONDS - start) / 60 )) min"

results=$work/results/asap7/$top/base
reports=$work/reports/asap7/$top/base
netlist=$results/1_2_yosys.v
[ -f "$netlist" ] || { echo "synth $top: error: no netlist $netlist" >&2; exit 1; }

# Time it at the slow corner
libs=$(cd "$work" && "${flow[@]}" -s print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "synth $top: error: no slow-corner libraries" >&2; exit 1; }
sdc="$root/$block_sdc"
[ -n "$unit" ] && sdc="$sdc $root/$unit_sdc"
echo "synth $top: OpenSTA at the slow corner with $(echo $sdc | sed "s|$root/||g")"
if ! PYR_LIBS="$libs" PYR_NETLIST="$netlist" PYR_TOP="$top" PYR_SDC="$sdc" \
  PYR_REPORT="$work/timing.txt" NUM_CORES="$cores" \
  sta -no_init -exit syn/report_timing.tcl > "$work/sta.log" 2>&1; then
  tail -20 "$work/sta.log" >&2
  echo "synth $top: error: OpenSTA failed, see $work/sta.log" >&2
  exit 1
fi

# Summarize
summary=(python3 syn/synth_summary.py --top "$top" --stat "$reports/synth_stat.txt"
  --timing "$work/timing.txt" --period $period)
[ -z "$unit" ] && summary+=(--hierarchy)
"${summary[@]}" | tee "$work/summary.txt"
