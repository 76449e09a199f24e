#!/usr/bin/env bash
# SymbiYosys proofs at the proof builds

set -u -o pipefail
cd "$(dirname "$0")/.."
root=$PWD

out=build/formal
out_ren=build/formal_ren
rtl=rtl
tasks="read write cmpl kill guard progress reach ren_tags ren_recover ren_reach"
expect=pass
fault_depth=""
task_timeout=900

while [ $# -gt 0 ]; do
  case "$1" in
    --out) out=$2; out_ren=$2; shift 2 ;;
    --rtl) rtl=$2; shift 2 ;;
    --tasks) tasks=$2; shift 2 ;;
    --timeout) task_timeout=$2; shift 2 ;;
    --expect-fail) expect=fail; shift ;;
    --fault-depth) fault_depth=$2; shift 2 ;;
    *) echo "usage: formal/run_formal.sh [--out DIR] [--rtl DIR] [--tasks LIST] [--timeout S]" \
         "[--expect-fail [--fault-depth N]]" >&2
       exit 2 ;;
  esac
done

passed=0
failed=0

# Report a result and count it
record() {
  local label=$1 status=$2 detail=$3
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "PASS  $label ($detail)"
  else
    failed=$((failed + 1))
    echo "FAIL  $label ($detail)"
  fi
}

# Print the -G options of a proof build, one per line
build_options() {
  local build=$1
  printf 'print:\n\t@printf "%%s\\n" "$(origin %s)" $(%s)\n' "$build" "$build" |
    make -s --no-print-directory -f builds.mk -f - print |
    { read -r origin; [ "$origin" != undefined ] || exit 1; cat; }
}

# Write a sized value such as 6'o53 in decimal, because the slang command file
# reader takes the quote for the start of a string
plain_option() {
  local option=$1 name value base digits
  if [[ "$option" =~ ^(-G[A-Z_0-9]+=)[0-9]*\'([sS]?)([bodhBODH])([0-9a-fA-F_]+)$ ]]; then
    name=${BASH_REMATCH[1]}
    base=${BASH_REMATCH[3],,}
    digits=${BASH_REMATCH[4]//_/}
    case "$base" in
      b) value=$((2#$digits)) ;;
      o) value=$((8#$digits)) ;;
      d) value=$((10#$digits)) ;;
      h) value=$((16#$digits)) ;;
    esac
    echo "$name$value"
  else
    echo "$option"
  fi
}

# Check the tools before anything else
for tool in yosys sby yosys-smtbmc yices-smt2 bitwuzla timeout; do
  if ! command -v "$tool" > /dev/null; then
    record "tool $tool" fail "not found on PATH"
  fi
done
for list in pyr.f pyr_rename.f; do
  if [ ! -f "rtl/$list" ]; then
    record "file list" fail "rtl/$list missing"
  fi
done
if [ $failed -ne 0 ]; then
  echo "$passed passed, $failed failed"
  exit 1
fi

# Read the proof builds
mkdir -p "$out" "$out_ren"
if ! options=$(build_options BUILD_proof); then
  record "proof build" fail "BUILD_proof is not defined in builds.mk"
  echo "$passed passed, $failed failed"
  exit 1
fi
if ! ren_options=$(build_options BUILD_ren_proof); then
  record "proof build" fail "BUILD_ren_proof is not defined in builds.mk"
  echo "$passed passed, $failed failed"
  exit 1
fi

# List the sources with absolute paths, the RTL taken from the chosen folder.
# The block tasks read every unit, and the progress task the guard alone.
rtl_abs=$(cd "$rtl" && pwd)
{
  echo "+incdir+$rtl_abs"
  grep -v '^+' rtl/pyr.f | while read -r file; do
    [ -n "$file" ] && echo "$rtl_abs/$(basename "$file")"
  done
  for file in pyr_formal_lemmas.sv pyr_formal_read.sv pyr_formal_write.sv pyr_formal_kill.sv \
      pyr_formal_guard.sv pyr_formal_progress.sv pyr_formal_top.sv pyr_formal_binds.sv; do
    echo "$root/formal/$file"
  done
  for option in $options; do
    plain_option "$option"
  done
} > "$out/files.f"
{
  echo "+incdir+$rtl_abs"
  echo "$rtl_abs/pyr_sched_guard.v"
  for file in pyr_formal_guard.sv pyr_formal_progress.sv pyr_formal_guard_top.sv; do
    echo "$root/formal/$file"
  done
  for option in $options; do
    plain_option "$option"
  done
} > "$out/guard.f"

# List the rename engine sources and its harness
{
  echo "+incdir+$rtl_abs"
  grep -v '^+' rtl/pyr_rename.f | while read -r file; do
    [ -n "$file" ] && echo "$rtl_abs/$(basename "$file")"
  done
  for file in ren_tags.sv ren_recover.sv ren_lemmas.sv ren_top.sv; do
    echo "$root/formal/$file"
  done
  for option in $ren_options; do
    plain_option "$option"
  done
} > "$out_ren/ren_files.f"
echo "proof build: $(echo $options | tr '\n' ' ')"
echo "rename proof build: $(echo $ren_options | tr '\n' ' ')"
echo "sources: $rtl_abs"

# Name the SymbiYosys file of a task, without its extension
task_file() {
  case "$1" in
    ren_*) echo rename ;;
    *) echo pyr ;;
  esac
}

# Read a task's option from its SymbiYosys file
task_option() {
  local task=$1 name=$2
  sed -n "s/^$task: $name  *//p" "formal/$(task_file "$task").sby" | head -n 1
}

# Describe how a task ended: the method, its depth and what it reached
task_method() {
  local task=$1 log=$2 mode depth closed covered total
  mode=$(task_option "$task" mode)
  depth=$(task_option "$task" depth)
  if [ -n "$fault_depth" ]; then
    mode=bmc
    depth=$fault_depth
  fi
  case "$mode" in
    prove)
      closed=$(grep -o 'Trying induction in step [0-9]*' "$log" | tail -n 1 | grep -o '[0-9]*$')
      if grep -q 'successful proof by k-induction' "$log" && [ -n "$closed" ]; then
        echo "k-induction, depth $depth, closed at k = $((depth - closed))"
      else
        echo "k-induction, depth $depth, not closed"
      fi ;;
    bmc)
      echo "bmc, depth $depth" ;;
    cover)
      covered=$(grep -c 'Reached cover statement' "$log")
      if [ "$(task_file "$task")" = rename ]; then
        total=$(grep -c 'cover property' formal/ren_top.sv)
      else
        total=$(grep -c 'cover property' formal/pyr_formal_top.sv)
      fi
      echo "cover, depth $depth, $covered of $total reached" ;;
    *)
      echo "mode ${mode:-missing}" ;;
  esac
}

# Run one task and judge it from the status SymbiYosys writes
run_task() {
  local task=$1 name start=$SECONDS status detail failing code elapsed dir
  name=$(task_file "$task")
  if [ "$name" = rename ]; then dir=$out_ren/$task; else dir=$out/$task; fi
  rm -rf "$dir"
  mkdir -p "$dir"
  cp "formal/$name.sby" "$dir/$name.sby"

  # Look for a fault with a bounded run from reset, without the helper
  # invariants, so that the property itself fails first. The guard task runs
  # with GUARD_KILLS at 1, which its facts do not depend on, so that a guard
  # starts within a few cycles. The rename tasks run on bmc3, which reaches
  # their fault depths far sooner than the SMT engines.
  if [ -n "$fault_depth" ]; then
    sed -i -e "s/^$task: mode prove\$/$task: mode bmc/" -e "s/^$task: depth .*/$task: depth $fault_depth/" \
      -e "/^$task: read_slang/s/ -DPYR_FORMAL_LEMMAS//" \
      -e "/^guard: read_slang/s/read_slang /read_slang -GGUARD_KILLS=1 /" "$dir/$name.sby"
    if [ "$name" = rename ]; then
      sed -i -e "s/^$task: smtbmc .*/$task: abc bmc3/" "$dir/$name.sby"
    fi
  fi
  if [ "$name" = rename ]; then
    cp "$out_ren/ren_files.f" "$dir/"
  else
    cp "$out/files.f" "$out/guard.f" "$dir/"
  fi
  echo "start $task"
  (cd "$dir" && TMPDIR=/tmp timeout "$task_timeout" sby -f "$name.sby" "$task" > sby.log 2>&1)
  code=$?
  elapsed=$((SECONDS - start))
  status=$(awk '{print $1}' "$dir/${name}_$task/status" 2>/dev/null)
  failing=$(grep -o 'failed assertion [^ ]*' "$dir/sby.log" | sed 's/.*\.//' | sort -u | tr '\n' ' ')
  if [ $code -eq 124 ]; then
    status=TIMEOUT
  fi
  detail="$(task_method "$task" "$dir/sby.log"), ${status:-no status} in ${elapsed} s"
  [ -n "$failing" ] && detail="$detail, failing: ${failing% }"
  if [ "$expect" = pass ]; then
    if [ "$status" = PASS ]; then
      record "$task" pass "$detail"
    else
      record "$task" fail "$detail, see $dir/sby.log"
    fi
  else
    # A fault is caught only by a counterexample, never by an error or time-out
    if [ "$status" = FAIL ] && [ -n "$failing" ]; then
      record "$task caught the fault" pass "$detail"
    else
      record "$task missed the fault" fail "$detail, see $dir/sby.log"
    fi
  fi
}

for task in $tasks; do
  run_task "$task"
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
