#!/usr/bin/env bash
# Mutant equivalence check

set -u -o pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"

out=build/mutants
depth=12
top=""
loose=()
sequential=0
structural=0
after=""

usage() {
  echo "usage: dv/mutants/equiv.sh [--top MODULE] [--depth N] [--nomatch NAME]... [--struct] [--seq [--after INPUT]] ID BUILD" >&2
  exit 2
}

while [ $# -gt 0 ]; do
  case "$1" in
    --top) top=$2; shift 2 ;;
    --depth) depth=$2; shift 2 ;;
    --nomatch) loose+=("$2"); shift 2 ;;
    --seq) sequential=1; shift ;;
    --struct) structural=1; shift ;;
    --after) after=$2; shift 2 ;;
    -*) usage ;;
    *) break ;;
  esac
done
[ $# -eq 2 ] || usage
id=$1
build=$2

# Find the copies the mutant run left
gold=$root/$out/base
gate=$root/$out/$id
for tree in "$gold" "$gate"; do
  if [ ! -f "$tree/rtl/pyr.f" ]; then
    echo "FAIL: $tree/rtl/pyr.f missing, run dv/mutants/run.sh $id first"
    exit 1
  fi
done
if [ ! -f "$gate/mutant.diff" ]; then
  echo "FAIL: $id was not applied in $gate"
  exit 1
fi
file=$(sed -n 's/^+++ .*\/\(rtl\/[a-z_]*\.v\)$/\1/p' "$gate/mutant.diff" | head -1)
[ -n "$top" ] || top=$(basename "$file" .v)

# Read the parameters of the build without the shell escapes
if ! options=$(printf 'show:\n\t$(info $(BUILD_$(NAME)))\n\t@:\n' |
    make -s --no-print-directory -f builds.mk -f - show NAME="$build" | tr -d '\\'); then
  echo "FAIL: build $build not in builds.mk"
  exit 1
fi

# Check both versions from reset with a miter and an unbounded proof
sequential_check() {
  local dir=$root/$out/$id/seq-$top-$build${after:+-after-$after} ports
  rm -rf "$dir"
  mkdir -p "$dir"

  # List the ports of the unit
  ports=$(cd "$dir" && TMPDIR=/tmp yosys -p "$(read_design "$gold"); portlist $top" 2>&1 |
    grep -E '^(input|output|inout) \[[0-9]+:0\] [A-Za-z_][A-Za-z0-9_]*$')
  if ! grep -q '^output' <<< "$ports" || ! grep -q '^input \[0:0\] rst$' <<< "$ports"; then
    echo "FAIL: no port list for $top"
    return 1
  fi
  if grep -q '^inout' <<< "$ports"; then
    echo "FAIL: $top has an inout port"
    return 1
  fi
  if [ -n "$after" ] && ! grep -q "^input \[0:0\] $after\$" <<< "$ports"; then
    echo "FAIL: $after is not a one-bit input of $top"
    return 1
  fi

  # Wrap both versions, hold reset in the first cycle and compare every later one
  {
    echo "module equiv_top ("
    echo "$ports" | awk '$1 == "input" {printf "%s    input wire %s %s", sep, $2, $3; sep = ",\n"}
                         END {print ""}'
    echo ");"
    echo "$ports" | awk '$1 == "output" {print "  wire " $2 " gold_" $3 ";"; print "  wire " $2 " gate_" $3 ";"}'
    for side in gold gate; do
      echo "  $side u_$side ("
      echo "$ports" | awk -v side=$side '$1 == "input" {printf "%s      .%s(%s)", sep, $3, $3; sep = ",\n"}
                                         $1 == "output" {printf "%s      .%s(%s_%s)", sep, $3, side, $3; sep = ",\n"}
                                         END {print ""}'
      echo "  );"
    done
    echo "  reg started = 1'b0;"
    echo "  reg armed = 1'b0;"
    echo "  always @(posedge clk) started <= 1'b1;"
    if [ -n "$after" ]; then
      echo "  always @(posedge clk) armed <= ~rst & (armed | $after);"
    else
      echo "  always @(posedge clk) armed <= 1'b1;"
    fi
    echo "  always @* begin"
    echo "    if (!started) assume (rst);"
    echo "$ports" | awk '$1 == "output" {print "    if (armed) assert (gold_" $3 " == gate_" $3 ");"}'
    echo "  end"
    echo "endmodule"
  } > "$dir/equiv_top.sv"

  # Both versions start from the same zero state, so only the reset cycle tells them apart
  {
    echo "[options]"
    echo "mode prove"
    echo
    echo "[engines]"
    echo "abc pdr"
    echo
    echo "[script]"
    read_design "$gold"
    echo "flatten"
    echo "setundef -zero -init"
    echo "rename $top gold"
    echo "design -stash gold_side"
    read_design "$gate"
    echo "flatten"
    echo "setundef -zero -init"
    echo "rename $top gate"
    echo "design -copy-from gold_side -as gold gold"
    echo "read_verilog -formal -sv equiv_top.sv"
    echo "prep -top equiv_top"
    echo "flatten"
    echo
    echo "[files]"
    echo "equiv_top.sv"
  } > "$dir/$id.sby"

  echo "equiv $id: $top in build $build, miter from reset with abc pdr"
  local start=$SECONDS code
  (cd "$dir" && TMPDIR=/tmp sby -f "$id.sby" > sby.log 2>&1)
  code=$?
  echo "equiv $id: sby exit code $code after $((SECONDS - start)) s, log in $dir/sby.log"
  if [ $code -eq 0 ] && grep -q "DONE (PASS" "$dir/sby.log"; then
    echo "PASS $id equivalent from reset"
    return 0
  fi
  grep -E "DONE|Assert failed|ERROR" "$dir/sby.log" | head -5
  echo "FAIL $id not shown equivalent"
  return 1
}

# Match both versions net by net and prove every pair with equiv_simple
structural_check() {
  local dir=$root/$out/$id/struct-$top-$build start=$SECONDS code
  rm -rf "$dir"
  mkdir -p "$dir"
  {
    read_design "$gold"
    echo "flatten"
    echo "rename $top gold"
    echo "design -stash gold_side"
    read_design "$gate"
    echo "flatten"
    echo "rename $top gate"
    echo "design -copy-from gold_side -as gold gold"
    echo "equiv_make gold gate equiv"
    echo "equiv_struct"
    echo "hierarchy -top equiv"
    echo "equiv_simple"
    echo "equiv_induct"
    echo "equiv_status -assert"
  } > "$dir/$id.ys"
  echo "equiv $id: $top in build $build, equiv_make and equiv_simple"
  (cd "$dir" && TMPDIR=/tmp yosys -q -l yosys.log "$id.ys" > /dev/null 2>&1)
  code=$?
  echo "equiv $id: yosys exit code $code after $((SECONDS - start)) s, log in $dir/yosys.log"
  if [ $code -eq 0 ] && grep -q "Equivalence successfully proven" "$dir/yosys.log"; then
    echo "PASS $id equivalent"
    return 0
  fi
  grep -E "unproven|ERROR" "$dir/yosys.log" | tail -3
  echo "FAIL $id not shown equivalent"
  return 1
}

read_design() {
  local tree=$1 files
  files=$(grep -v '^+' "$tree/rtl/pyr.f" | sed "s|^|$tree/|" | tr '\n' ' ')
  echo "read_slang --std 1364-2005 --unroll-limit=100000 -I$tree/rtl $files --top $top $options"
  echo "prep -top $top"
  echo "memory_map"
  echo "opt_clean"
}

if [ $sequential -eq 1 ]; then
  sequential_check
  exit $?
fi
if [ $structural -eq 1 ]; then
  structural_check
  exit $?
fi

# Write the eqy job
dir=$root/$out/$id/eqy-$top-$build
rm -rf "$dir"
mkdir -p "$dir"
{
  echo "[gold]"
  read_design "$gold"
  echo
  echo "[gate]"
  read_design "$gate"
  echo
  # Leave registers unmatched that may differ without being read
  if [ ${#loose[@]} -gt 0 ]; then
    echo "[match *]"
    for name in "${loose[@]}"; do
      echo "gold-nomatch $name"
      echo "gate-nomatch $name"
    done
    echo
  fi
  echo "[strategy sby]"
  echo "use sby"
  echo "depth $depth"
  echo "engine smtbmc bitwuzla"
} > "$dir/$id.eqy"

# Run it
echo "equiv $id: $top in build $build, depth $depth"
start=$SECONDS
(cd "$dir" && TMPDIR=/tmp eqy -f "$id.eqy" > eqy.log 2>&1)
code=$?
echo "equiv $id: eqy exit code $code after $((SECONDS - start)) s, log in $dir/eqy.log"
if [ $code -eq 0 ] && grep -q "Successfully proved designs equivalent" "$dir/eqy.log"; then
  echo "PASS $id equivalent"
  exit 0
fi
grep -E "Failed to prove|not equivalent|ERROR" "$dir/eqy.log" | head -5
echo "FAIL $id not shown equivalent"
exit 1
