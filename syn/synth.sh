#!/usr/bin/env bash
# Full-size synthesis and timing on ASAP7
set -euo pipefail
cd "$(dirname "$0")/.."

root=$PWD
work=$root/build/synth
mkdir -p "$work"
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
command -v sta >/dev/null || { echo "synth: error: sta is not on PATH" >&2; exit 1; }

# Synthesize the default build
echo "synth: running the OpenROAD flow synthesis in $work"
(cd "$work" && TMPDIR=/tmp make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  PYR_ROOT="$root" FLOW_VARIANT=full synth)

results=$work/results/asap7/pyr_top/full
netlist=$results/1_synth.v
[ -f "$netlist" ] || netlist=$results/1_2_yosys.v
[ -f "$netlist" ] || { echo "synth: error: no netlist in $results" >&2; exit 1; }

# Time it at the slow corner
libs=$(cd "$work" && make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  PYR_ROOT="$root" FLOW_VARIANT=full print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "synth: error: no slow-corner libraries found" >&2; exit 1; }
echo "synth: timing $netlist"
PYR_LIBS="$libs" PYR_NETLIST="$netlist" PYR_SDC="$root/syn/constraint.sdc" \
  sta -no_init -exit syn/report_timing.tcl | tee "$work/timing.rpt"
grep -q "worst slack" "$work/timing.rpt" || { echo "synth: error: no slack in the report" >&2; exit 1; }
echo "synth: cell count in $work/reports/asap7/pyr_top/full/synth_stat.txt"
