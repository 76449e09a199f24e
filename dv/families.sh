# Testbench families

# Print the family row of a build: source list, top module, folder of bound checkers and
# extra Verilator options. The prefix of the build name picks the row, and every other
# build is a register file build, whose sources are listed in family_sources. The rename
# testbench's many small classes compile in half the processor time when grouped into
# four files.
family_of() {
  local prefix rest
  while read -r prefix rest; do
    if [ "$prefix" = "*" ] || [[ "$1" == "$prefix"* ]]; then
      echo "$rest"
      return
    fi
  done << 'TABLE'
ren_ dv/rename/tb.f pyr_ren_tb_top dv/rename/checkers --output-groups 4
int_ dv/integ/tb.f pyr_int_top dv/rename/checkers
* - pyr_tb_top dv/checkers
TABLE
}

# Print the sources of a build one a line, from the tree in the current folder. The
# checkers of a folder enter once it holds a *_binds.sv file, which comes last, and the
# cover points are kept beside the source list.
family_sources() {
  local list top checkers extra binds file
  read -r list top checkers extra <<< "$(family_of "$1")"

  # List the register file testbench
  if [ "$list" = - ]; then
    printf '%s\n' -f rtl/pyr.f dv/tb/pyr_tb_if.sv dv/env/pyr_tb_pkg.sv dv/tb/pyr_tb_top.sv
    binds=$checkers/pyr_binds.sv
    if ! [ -f "$binds" ]; then
      echo "build $1: note: $binds not present, building without bound checkers" >&2
      return
    fi
    for file in "$checkers"/*.vlt dv/coverage/*.vlt "$checkers"/*.sv dv/coverage/*.sv; do
      [ -f "$file" ] && [ "$file" != "$binds" ] && echo "$file"
    done
    echo "$binds"
    return
  fi

  # List a family's testbench and its bound checkers
  echo -f
  echo "$list"
  binds=$(ls "$checkers"/*_binds.sv 2> /dev/null | head -n 1)
  if [ -n "$binds" ]; then
    for file in "$checkers"/*.vlt "$checkers"/*.sv; do
      [ -f "$file" ] && [ "$file" != "$binds" ] && echo "$file"
    done
    echo "$binds"
  else
    echo "build $1: note: no *_binds.sv in $checkers, building without bound checkers" >&2
  fi
  for file in "${list%/*}"/coverage/*.vlt "${list%/*}"/coverage/*.sv; do
    [ -f "$file" ] && echo "$file"
  done
}

# Hash a seed name as pyr_seed_hash of the testbench does (FNV-1a), cut to the 31 bits
# that +verilator+seed accepts
seed_hash() {
  local name=$1 hash=2166136261 i code
  for ((i = 0; i < ${#name}; i++)); do
    printf -v code '%d' "'${name:i:1}"
    hash=$(( ((hash ^ code) * 16777619) & 0xFFFFFFFF ))
  done
  echo $(( hash & 0x7FFFFFFF ))
}
