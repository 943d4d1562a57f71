#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# gatesyn_elab.sh
# Synthesis elaboration check of one build
# -----------------------------------------------------------------------------

set -euo pipefail

top=$1
shift

list_args=()
for file_list in "$@"; do
  list_args+=(-f "$file_list")
done

# The clock gate wrapper is a latch by design and stays a black box
exec gatesyn lint --top "$top" --rules chip --no-latches --blackbox lhn_clk_gate "${list_args[@]}"
