#!/usr/bin/env bash
# Gate-level checks of the rename engine
set -euo pipefail
cd "$(dirname "$0")/../.."

if [ $# -ne 3 ]; then
  echo "usage: syn/gate/run_ren_gate.sh NETLIST|rtl 'NAME VALUE ...' OUT_DIR" >&2
  exit 2
fi
netlist=$1
params=$2
out=$3
tb=syn/gate/pyr_ren_gate_tb.v
tb_params="THREADS AREGS PREGS WIDTH ROB_BITS CKPTS WR_LANES OP_BITS"

for tool in iverilog vvp; do
  command -v $tool >/dev/null || { echo "gate: error: $tool is not on PATH" >&2; exit 1; }
done
mkdir -p "$out"

# Pass the build's parameters to the testbench
# Parameters left out keep the pyr_rename defaults in the netlist and in the
# testbench alike.
options=()
set -- $params
while [ $# -ge 2 ]; do
  if [[ " $tb_params " == *" $1 "* ]]; then
    options+=("-Ppyr_ren_gate_tb.$1=$2")
  fi
  shift 2
done
[ $# -eq 0 ] || { echo "gate: error: odd parameter list '$params'" >&2; exit 1; }

# Pick the design, the netlist with its cell models or the RTL
# The RTL form checks the testbench's expectations against the source.
if [ "$netlist" = rtl ]; then
  design=(-DRTL_DUT -c rtl/pyr_rename.f)
  echo "gate: Icarus Verilog $(iverilog -V 2>&1 | sed -n 's/^Icarus Verilog version \([^ ]*\).*/\1/p')" \
    "on the RTL of rtl/pyr_rename.f"
  echo "gate: testbench $tb, ${options[*]}"
else
  : "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
  cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
  [ -f "$netlist" ] || { echo "gate: error: no netlist $netlist" >&2; exit 1; }
  ls "$cells"/*RVT*.v "$cells/empty.v" >/dev/null || { echo "gate: error: no cell models in $cells" >&2; exit 1; }
  design=("$netlist" "$cells"/*RVT*.v "$cells/empty.v")
  echo "gate: Icarus Verilog $(iverilog -V 2>&1 | sed -n 's/^Icarus Verilog version \([^ ]*\).*/\1/p')" \
    "on $netlist"
  echo "gate: cell models $cells/*RVT*.v and empty.v, testbench $tb, ${options[*]}"

  # Check that the testbench connects every port of the netlist
  # Icarus leaves an unconnected input floating without a warning.
  ports=$(sed -n '/^module pyr_rename *(/,/);/p' "$netlist" | tr -d '\n' | sed 's/^module pyr_rename *(//; s/);.*//' |
    tr ',' '\n' | tr -d ' ')
  [ -n "$ports" ] || { echo "gate: error: no module pyr_rename in $netlist" >&2; exit 1; }
  for port in $ports; do
    if ! grep -q "\.$port($port)" "$tb"; then
      echo "gate: error: the testbench does not connect port $port" >&2
      exit 1
    fi
  done
  echo "gate: all $(echo "$ports" | wc -l) ports of pyr_rename connected"
fi
echo "gate: the bound checkers of dv/checkers are left out, because the netlist has no internal signals for them"

# Compile
# A port width mismatch only warns in Icarus, so any warning stops the run.
if ! iverilog -g2005 -o "$out/gate.vvp" -s pyr_ren_gate_tb "${options[@]}" "$tb" "${design[@]}" \
  > "$out/compile.log" 2>&1; then
  cat "$out/compile.log" >&2
  echo "gate: error: compile failed" >&2
  exit 1
fi
if grep -qi "warning" "$out/compile.log"; then
  grep -i "warning" "$out/compile.log" | head -20 >&2
  echo "gate: error: compile warnings, see $out/compile.log" >&2
  exit 1
fi

# Run each test
status=0
for test in reset directed; do
  case $test in
    reset) echo "gate reset: from X, reset held under busy inputs, outputs known and idle afterwards" ;;
    directed) echo "gate directed: groups on two threads, checkpoints, commits, a flush and ROB id wrap" ;;
  esac
  start=$SECONDS
  if ! timeout 1800 vvp -n "$out/gate.vvp" +test=$test > "$out/$test.log" 2>&1; then
    echo "gate $test: error: the simulation failed or timed out, see $out/$test.log" >&2
    status=1
    continue
  fi
  grep "^gate $test: error" "$out/$test.log" | head -10 || true
  if grep -q "^gate $test: PASS$" "$out/$test.log"; then
    echo "gate $test: PASS in $((SECONDS - start)) s ($(grep -c "group .* shown" "$out/$test.log") groups shown)"
  else
    tail -3 "$out/$test.log"
    echo "gate $test: FAIL, see $out/$test.log"
    status=1
  fi
done
exit $status
