#!/usr/bin/env bash
# Gate-level checks of the synthesized netlist
set -euo pipefail
cd "$(dirname "$0")/../.."

if [ $# -ne 3 ]; then
  echo "usage: syn/gate/run_gate.sh NETLIST 'NAME VALUE ...' OUT_DIR" >&2
  exit 2
fi
netlist=$1
params=$2
out=$3
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
tb=syn/gate/pyr_gate_tb.v
tb_params="THREADS PREGS ISSUE_WIDTH DATA_BITS ROB_BITS OP_BITS LAT_ALU LAT_MUL LAT_LOAD PORT_CLASSES"

for tool in iverilog vvp; do
  command -v $tool >/dev/null || { echo "gate: error: $tool is not on PATH" >&2; exit 1; }
done
[ -f "$netlist" ] || { echo "gate: error: no netlist $netlist" >&2; exit 1; }
mkdir -p "$out"

# Pass the build's parameters to the testbench
# Parameters left out keep the pyr_top defaults in the netlist and in the
# testbench alike.
options=()
set -- $params
while [ $# -ge 2 ]; do
  if [[ " $tb_params " == *" $1 "* ]]; then
    options+=("-Ppyr_gate_tb.$1=$2")
  fi
  shift 2
done

echo "gate: Icarus Verilog $(iverilog -V 2>&1 | sed -n 's/^Icarus Verilog version \([^ ]*\).*/\1/p')" \
  "on $netlist"
echo "gate: cell models $cells/*RVT*.v and empty.v, testbench $tb, ${options[*]}"
echo "gate: the bound checkers of dv/checkers/pyr_binds.sv are left out, because the netlist" \
  "has no internal signals for them"

# Check that the testbench connects every port of the netlist
# Icarus leaves an unconnected input floating without a warning.
ports=$(sed -n '/^module pyr_top *(/,/);/p' "$netlist" | sed 's/^module pyr_top *(//; s/);.*//' | tr ',' '\n' |
  tr -d ' ')
[ -n "$ports" ] || { echo "gate: error: no module pyr_top in $netlist" >&2; exit 1; }
for port in $ports; do
  if ! grep -q "\.$port($port)" "$tb"; then
    echo "gate: error: the testbench does not connect port $port" >&2
    exit 1
  fi
done
echo "gate: all $(echo "$ports" | wc -l) ports of pyr_top connected"

# Compile
# A port width mismatch only warns in Icarus, so any warning stops the run.
if ! iverilog -g2005 -o "$out/gate.vvp" -s pyr_gate_tb "${options[@]}" "$tb" "$netlist" \
  "$cells"/*RVT*.v "$cells/empty.v" > "$out/compile.log" 2>&1; then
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
    reset) echo "gate reset: from X, reset held, control outputs known and idle afterwards" ;;
    directed) echo "gate directed: 13 micro-ops on two threads, load hit and miss, fill, flush" ;;
  esac
  start=$SECONDS
  if ! vvp -n "$out/gate.vvp" +test=$test > "$out/$test.log" 2>&1; then
    echo "gate $test: error: the simulation failed, see $out/$test.log" >&2
    status=1
    continue
  fi
  grep "^gate $test: error" "$out/$test.log" | head -10 || true
  if grep -q "^gate $test: PASS$" "$out/$test.log"; then
    echo "gate $test: PASS in $((SECONDS - start)) s ($(grep -c "micro-op .* on port" "$out/$test.log") issues)"
  else
    tail -3 "$out/$test.log"
    echo "gate $test: FAIL, see $out/$test.log"
    status=1
  fi
done
exit $status
