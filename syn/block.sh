# Block of a flow run

# Find the block of the unit
# A unit belongs to the block whose file list holds its source file.
if [ -n "$unit" ]; then
  source_file=$(grep -l "^module $unit\b" rtl/*.v | head -1 || true)
  if [ -z "$source_file" ]; then
    echo "$script: error: no module $unit in rtl/" >&2
    exit 1
  fi
  if grep -qxF "$source_file" rtl/pyr_rename.f; then
    unit_block=rename
  elif grep -qxF "$source_file" rtl/pyr.f; then
    unit_block=regfile
  else
    echo "$script: error: $source_file is in neither rtl/pyr.f nor rtl/pyr_rename.f" >&2
    exit 1
  fi
  if [ -n "$block" ] && [ "$block" != "$unit_block" ]; then
    echo "$script: error: $unit belongs to BLOCK=$unit_block, not BLOCK=$block" >&2
    exit 1
  fi
  block=$unit_block
fi

# Pick the file list and constraints of the block
case ${block:-regfile} in
  regfile)
    block_top=pyr_top
    file_list=rtl/pyr.f
    block_sdc=syn/constraint.sdc
    unit_sdc=syn/unit.sdc
    ;;
  rename)
    block_top=pyr_rename
    file_list=rtl/pyr_rename.f
    block_sdc=syn/rename.sdc
    unit_sdc=syn/rename_unit.sdc
    ;;
  *)
    echo "$script: error: BLOCK must be regfile or rename, not $block" >&2
    exit 2
    ;;
esac
