#!/usr/bin/env bash
# Gate-level checks of a synthesized block
set -euo pipefail
cd "$(dirname "$0")/../.."

if [ $# -ne 4 ]; then
  echo "usage: syn/gate/run_gate.sh pyr_top|pyr_rename NETLIST|rtl 'NAME VALUE ...' OUT_DIR" >&2
  exit 2
fi
top=$1
netlist=$2
params=$3
out=$4

# Pick the testbench of the block
case $top in
  pyr_top)
    tb_top=pyr_gate_tb
    tb_params="THREADS PREGS ISSUE_WIDTH DATA_BITS ROB_BITS OP_BITS LAT_ALU LAT_MUL LAT_LOAD PORT_CLASSES"
    file_list=""
    binds=dv/checkers/pyr_binds.sv
    reset_text="from X, reset held, control outputs known and idle afterwards"
    directed_text="13 micro-ops on two threads, load hit and miss, fill, flush"
    progress_pattern="micro-op .* on port"
    progress_name="issues"
    ;;
  pyr_rename)
    tb_top=pyr_ren_gate_tb
    tb_params="THREADS AREGS PREGS WIDTH ROB_BITS CKPTS WR_LANES OP_BITS"
    file_list=rtl/pyr_rename.f
    binds=dv/rename/checkers/pyr_ren_binds.sv
    reset_text="from X, reset held under busy inputs, outputs known and idle afterwards"
    directed_text="groups on two threads, checkpoints, commits, a flush and ROB id wrap"
    progress_pattern="group .* shown"
    progress_name="groups shown"
    ;;
  *)
    echo "gate: error: no gate-level testbench for $top" >&2
    exit 2
    ;;
esac
tb=syn/gate/$tb_top.v

for tool in iverilog vvp; do
  command -v $tool >/dev/null || { echo "gate: error: $tool is not on PATH" >&2; exit 1; }
done
mkdir -p "$out"

# Pass the build's parameters to the testbench
# Parameters left out keep the defaults of the block in the netlist and in the
# testbench alike.
options=()
set -- $params
while [ $# -ge 2 ]; do
  if [[ " $tb_params " == *" $1 "* ]]; then
    options+=("-P$tb_top.$1=$2")
  fi
  shift 2
done
[ $# -eq 0 ] || { echo "gate: error: odd parameter list '$params'" >&2; exit 1; }
version=$(iverilog -V 2>&1 | sed -n 's/^Icarus Verilog version \([^ ]*\).*/\1/p')

# Pick the design, the netlist with its cell models or the RTL
# The RTL form checks the testbench's expectations against the source. Only
# the rename engine's testbench builds it.
if [ "$netlist" = rtl ]; then
  [ -n "$file_list" ] || { echo "gate: error: $tb has no RTL form" >&2; exit 2; }
  design=(-DRTL_DUT -c "$file_list")
  echo "gate: Icarus Verilog $version on the RTL of $file_list"
  echo "gate: testbench $tb, ${options[*]}"
else
  : "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
  cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
  [ -f "$netlist" ] || { echo "gate: error: no netlist $netlist" >&2; exit 1; }
  ls "$cells"/*RVT*.v "$cells/empty.v" >/dev/null || { echo "gate: error: no cell models in $cells" >&2; exit 1; }
  design=("$netlist" "$cells"/*RVT*.v "$cells/empty.v")
  echo "gate: Icarus Verilog $version on $netlist"
  echo "gate: cell models $cells/*RVT*.v and empty.v, testbench $tb, ${options[*]}"

  # Check that the testbench connects every port of the netlist
  # Icarus leaves an unconnected input floating without a warning.
  ports=$(sed -n "/^module $top *(/,/);/p" "$netlist" | tr -d '\n' | sed "s/^module $top *(//; s/);.*//" |
    tr ',' '\n' | tr -d ' ')
  [ -n "$ports" ] || { echo "gate: error: no module $top in $netlist" >&2; exit 1; }
  for port in $ports; do
    if ! grep -q "\.$port($port)" "$tb"; then
      echo "gate: error: the testbench does not connect port $port" >&2
      exit 1
    fi
  done
  echo "gate: all $(echo "$ports" | wc -l) ports of $top connected"
  echo "gate: the bound checkers of $binds are left out, because the netlist has no internal signals for them"
fi

# Compile
# A port width mismatch only warns in Icarus, so any warning stops the run.
if ! iverilog -g2005 -o "$out/gate.vvp" -s $tb_top "${options[@]}" "$tb" "${design[@]}" \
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
    reset) echo "gate reset: $reset_text" ;;
    directed) echo "gate directed: $directed_text" ;;
  esac
  start=$SECONDS
  if ! timeout 1800 vvp -n "$out/gate.vvp" +test=$test > "$out/$test.log" 2>&1; then
    echo "gate $test: error: the simulation failed or timed out, see $out/$test.log" >&2
    status=1
    continue
  fi
  grep "^gate $test: error" "$out/$test.log" | head -10 || true
  if grep -q "^gate $test: PASS$" "$out/$test.log"; then
    echo "gate $test: PASS in $((SECONDS - start)) s ($(grep -c "$progress_pattern" "$out/$test.log") $progress_name)"
  else
    tail -3 "$out/$test.log"
    echo "gate $test: FAIL, see $out/$test.log"
    status=1
  fi
done
exit $status
