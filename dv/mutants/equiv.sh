#!/usr/bin/env bash
# Mutant equivalence check

set -u -o pipefail
cd "$(dirname "$0")/../.."
root=$PWD
mode=eqy
jobs=$(nproc)
top=""
after=""
out=build/mutants
loose=()

usage() {
  echo "usage: dv/mutants/equiv.sh [-j JOBS] [--out DIR] [--top MODULE] [--nomatch NAME]..." \
    "[--struct | --seq [--after INPUT]] ID BUILD" >&2
  exit 2
}
while [ $# -gt 0 ]; do
  case "$1" in
    -j) jobs=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --top) top=$2; shift 2 ;;
    --nomatch) loose+=("$2"); shift 2 ;;
    --struct) mode=struct; shift ;;
    --seq) mode=seq; shift ;;
    --after) after=$2; shift 2 ;;
    -*) usage ;;
    *) break ;;
  esac
done
[ $# -eq 2 ] || usage
id=$1
build=$2
out=$(cd "$out" 2> /dev/null && pwd) || { echo "FAIL: no run folder $out"; exit 1; }
gold=$out/base
gate=$out/$id
for tool in yosys eqy sby; do
  command -v "$tool" > /dev/null || { echo "FAIL: $tool not found"; exit 1; }
done

# Find the copies of the last run and the parameters of the build
file=$(awk -F'\t' -v id="$id" '$1 == id {print $3}' dv/mutants/mutants.tsv)
if [ -z "$file" ] || [ ! -s "$gate/mutant.diff" ] || [ ! -f "$gold/$file" ]; then
  echo "FAIL: no mutated copy of $id in $out, run dv/mutants/run.sh --out $out $id first"
  exit 1
fi
list=rtl/pyr.f
grep -qx "$file" rtl/pyr_rename.f 2> /dev/null && list=rtl/pyr_rename.f
grep -q "^BUILD_$build :=" builds.mk || { echo "FAIL: build $build not in builds.mk"; exit 1; }
options=$(printf 'p:\n\t$(info $(BUILD_$(NAME)))\n\t@:\n' |
  make -s --no-print-directory -f builds.mk -f - p NAME="$build" | tr -d '\\')
top=${top:-$(basename "$file" .v)}
dir=$gate/$mode-$top-$build${after:+-after-$after}
rm -rf "$dir" && mkdir -p "$dir" && cd "$dir"

# Print the Yosys commands that read one side, flattened and renamed
read_side() {
  echo "read_slang --std 1364-2005 --unroll-limit=100000 -I$1/rtl" \
    "$(grep -v '^+' "$1/$list" | sed "s|^|$1/|" | tr '\n' ' ')--top $top $options"
  echo "prep -top $top"
  echo "memory_map"
  echo "opt_clean"
  [ -z "${2:-}" ] && return
  echo "flatten"
  [ "$mode" = seq ] && echo "setundef -zero -init"
  echo "rename $top $2"
  [ "$2" = gold ] && echo "design -stash gold" || echo "design -copy-from gold -as gold gold"
}

# eqy: partition at every net of the same name and prove each part with SymbiYosys
if [ "$mode" = eqy ]; then
  {
    printf '[gold]\n%s\n\n[gate]\n%s\n\n' "$(read_side "$gold")" "$(read_side "$gate")"
    if [ ${#loose[@]} -gt 0 ]; then
      echo "[match *]"
      for name in "${loose[@]}"; do
        printf 'gold-nomatch %s\ngate-nomatch %s\n' "$name" "$name"
      done
      echo
    fi
    printf '[strategy sby]\nuse sby\ndepth 12\nengine smtbmc bitwuzla\n'
  } > "$id.eqy"
  command=(eqy -f -j "$jobs" "$id.eqy")
  proved="Successfully proved designs equivalent"

# struct: the same net-by-net proof inside one Yosys run, without the partition overhead
elif [ "$mode" = struct ]; then
  {
    read_side "$gold" gold
    read_side "$gate" gate
    printf '%s\n' "equiv_make gold gate equiv" "equiv_struct" "hierarchy -top equiv" \
      "equiv_simple" "equiv_induct" "equiv_status -assert"
  } > "$id.ys"
  command=(yosys -q -l yosys.log "$id.ys")
  proved="Equivalence successfully proven"

# seq: both sides from the same zero state with reset in the first cycle, outputs compared
# in every later cycle, or only once INPUT has been high since reset
else
  ports=$(yosys -p "$(read_side "$gold"); portlist $top" 2>&1 |
    grep -E '^(input|output) \[[0-9]+:0\] [A-Za-z_][A-Za-z0-9_]*$')
  grep -q '^input \[0:0\] rst$' <<< "$ports" || { echo "FAIL: no rst input on $top"; exit 1; }
  [ -z "$after" ] || grep -q "^input \[0:0\] $after\$" <<< "$ports" ||
    { echo "FAIL: $after is not a one-bit input of $top"; exit 1; }
  awk -v after="$after" '
    $1 == "input" { inputs = inputs sep "    input wire " $2 " " $3; sep = ",\n"; names[++n] = $3 }
    $1 == "output" { outputs[++m] = $3; widths[m] = $2 }
    END {
      print "module equiv_top (\n" inputs "\n);"
      for (i = 1; i <= m; i++) print "  wire " widths[i] " gold_" outputs[i] ", gate_" outputs[i] ";"
      for (side = 0; side < 2; side++) {
        name = side ? "gate" : "gold"; line = "  " name " u_" name " ("; glue = ""
        for (i = 1; i <= n; i++) { line = line glue "." names[i] "(" names[i] ")"; glue = ", " }
        for (i = 1; i <= m; i++) line = line glue "." outputs[i] "(" name "_" outputs[i] ")"
        print line ");"
      }
      print "  reg started = 1'\''b0;\n  reg armed = 1'\''b0;"
      print "  always @(posedge clk) started <= 1'\''b1;"
      print "  always @(posedge clk) armed <= " (after ? "~rst & (armed | " after ")" : "1'\''b1") ";"
      print "  always @* begin\n    if (!started) assume (rst);"
      for (i = 1; i <= m; i++) print "    if (armed) assert (gold_" outputs[i] " == gate_" outputs[i] ");"
      print "  end\nendmodule"
    }' <<< "$ports" > equiv_top.sv
  {
    printf '[options]\nmode prove\n\n[engines]\nabc pdr\n\n[script]\n'
    read_side "$gold" gold
    read_side "$gate" gate
    printf 'read_verilog -formal -sv equiv_top.sv\nprep -top equiv_top\nflatten\n\n'
    printf '[files]\nequiv_top.sv\n'
  } > "$id.sby"
  command=(sby -f "$id.sby")
  proved="DONE (PASS"
fi

# Run the check, and pass only on the tool's own statement of the proof
echo "equiv $id: $mode check of $top in build $build${after:+ after $after}, in $dir"
start=$SECONDS
TMPDIR=/tmp "${command[@]}" > run.log 2>&1
code=$?
echo "equiv $id: exit code $code after $((SECONDS - start)) s"
if [ $code -eq 0 ] && grep -qsF "$proved" run.log yosys.log; then
  echo "PASS $id equivalent"
  exit 0
fi
grep -hsE "unproven|Failed|not equivalent|Assert failed|ERROR" run.log yosys.log | head -5
echo "FAIL $id not shown equivalent"
exit 1
