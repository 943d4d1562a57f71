#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# poppy_run.sh
# Compile and run one test in the second simulator
# -----------------------------------------------------------------------------

set -euo pipefail

top=$1
file_list=$2
seed=$3
shift 3

exec poppy sim --timescale 1ns/1ps -f "$file_list" --top "$top" --seed "$seed" "$@"
