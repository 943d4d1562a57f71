#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run.sh
# Run top-level tests on a copy with one port fault
# -----------------------------------------------------------------------------

# Usage: dv/faults/run.sh FAULT "TEST..." [SIM]
# FAULT is one of IO_STALE, IO_BYTE, SNP_STATE, POISON_LOST, POISON_STRAY,
# POISON_STICKY, STAND_IN_DATA, READY_IN_INIT, AR_EXTRA, APB_ALIAS, APB_WAIT,
# APB_FIELDS, MAINT_REFUSED and MAINT_SLOW.
# The copy goes to build/faults/FAULT, where the block is renamed lhn_top_core
# and wrapped by lhn_top_fault.sv. The bench's paths into the block and the
# cover bind are moved down one level to match. A test that fails there has
# caught the fault.

set -euo pipefail

fault=$1
tests=$2
sim=${3:-verilator}
root=$(cd "$(dirname "$0")/../.." && pwd)
copy=$root/build/faults/$fault

case $fault in
  IO_STALE | IO_BYTE | SNP_STATE | POISON_LOST | POISON_STRAY | POISON_STICKY | STAND_IN_DATA | READY_IN_INIT | \
    AR_EXTRA | APB_ALIAS | APB_WAIT | APB_FIELDS | MAINT_REFUSED | MAINT_SLOW) ;;
  *) echo "run.sh: unknown fault $fault"; exit 2 ;;
esac

# Copy of the tree
mkdir -p "$copy"
rsync -a --delete --exclude /build --exclude /.git "$root/" "$copy/"

# Block renamed and wrapped
sed -i 's/^module lhn_top$/module lhn_top_core/' "$copy/rtl/top/lhn_top.sv"
if ! grep -q '^module lhn_top_core$' "$copy/rtl/top/lhn_top.sv"; then
  echo "run.sh: the block's module line was not found"
  exit 2
fi
{ echo "\`define LHN_FAULT_$fault"; cat "$root/dv/faults/lhn_top_fault.sv"; } >"$copy/rtl/top/lhn_top_fault.sv"
echo "rtl/top/lhn_top_fault.sv" >>"$copy/rtl/lhn_top.f"

# Bench paths one level down
sed -i 's/u_dut\./u_dut.u_core./g' "$copy/dv/top/tb_top.sv"
sed -i 's/^bind lhn_top /bind lhn_top_core /' "$copy/dv/cover/lhn_top_cover.sv"

cd "$copy"
make test TESTS="$tests" SIM="$sim"
