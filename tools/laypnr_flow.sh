#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# laypnr_flow.sh
# Synthesis, layout and equivalence of the units
# -----------------------------------------------------------------------------

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd -P)
cd "$root" || exit 1

time_limit=${PNR_TIME_LIMIT:-7200}
jobs=${PNR_JOBS:-1}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
config=$root/syn/config.mk

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

# TOP=all takes the list LHN_UNITS of the layout settings
units=${TOP:-}
if [[ $units == all ]]; then
  units=$(make -s -f "$config" --eval 'print-units: ; @echo $(LHN_UNITS)' print-units) ||
    { echo "pnr: cannot read LHN_UNITS from $config" >&2; exit 1; }
fi
[[ -n $units ]] || { echo "pnr: name the units, as in make pnr TOP=lhn_atomic, or TOP=all" >&2; exit 1; }

# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------

run_unit() {
  local top=$1
  local work=$root/build/pnr/$top
  local results=$work/results/asap7/$top/base
  local logs=$work/logs/asap7/$top/base
  local laypnr_exe status start elapsed

  fail() {
    echo "pnr $top: FAILED, $*" >&2
    [[ -d $work ]] && echo "FAILED, $*" >>"$work/summary.txt"
    return 1
  }

  [[ -f $flow_home/Makefile ]] || { fail "no flow scripts in $flow_home"; return 1; }
  laypnr_exe=$(command -v laypnr) || { fail "laypnr is not on PATH"; return 1; }

  rm -rf "$work"
  mkdir -p "$results"
  {
    git -C "$root" log -1 --format=%h -- rtl
    [[ -n $(git -C "$root" status --porcelain -- rtl) ]] && echo "with uncommitted RTL"
  } | paste -sd' ' - >"$work/rtl_commit.txt"

  # Synthesis, with the stages that guide the equivalence check, and the unit's
  # file lists where the layout settings give them
  local list
  list=$(make -s -f "$config" --eval "print-list: ; @echo \$(LHN_LIST_$top)" print-list) ||
    { fail "cannot read LHN_LIST_$top from $config"; return 1; }
  SYNTH_STAGES=1 SYNTH_EFFORT= TOP=$top LIST=$list "$root/tools/gatesyn_synth.sh" >/dev/null ||
    { fail "synthesis failed, see build/synth/$top/summary.txt"; return 1; }

  # The netlist stands in for the flow's own synthesis, which -o keeps from running
  cp "$root/build/synth/$top/$top.v" "$results/1_2_yosys.v"
  cp "$root/syn/lhn.sdc" "$results/1_2_yosys.sdc"
  local flow_args=(
    -f "$flow_home/Makefile"
    DESIGN_CONFIG="$config"
    DESIGN_NAME="$top"
    WORK_HOME="$work"
    OPENROAD_EXE="$laypnr_exe"
    -o "$results/1_2_yosys.v"
    -o "$results/1_2_yosys.sdc"
  )
  case $top in
    lhn_slc_data)
      flow_args+=(
        PRE_CTS_TCL="$root/tools/laypnr_repair.tcl"
        PRE_GLOBAL_ROUTE_TCL="$root/tools/laypnr_repair.tcl"
      )
      ;;
  esac

  echo "pnr $top: flow in $work"
  start=$SECONDS
  timeout "$time_limit" make "${flow_args[@]}" finish >"$work/flow.log" 2>&1
  status=$?
  elapsed=$((SECONDS - start))
  echo "flow time (s) $elapsed" >"$work/flow_time.txt"
  [[ $status -eq 124 ]] && { fail "timed out after $time_limit s, see $work/flow.log"; return 1; }
  [[ $status -eq 0 ]] || { fail "the flow exited with $status, see $work/flow.log"; return 1; }
  [[ -f $results/6_final.odb && -f $results/6_final.v ]] || { fail "no final layout"; return 1; }

  # Timing at each corner on the extracted final layout, in the flow's environment
  timeout 1800 make "${flow_args[@]}" RUN_SCRIPT="$root/syn/signoff_timing.tcl" \
    RUN_LOG_NAME_STEM=signoff_timing run >"$work/signoff.log" 2>&1 ||
    { fail "sign-off timing did not run, see $work/signoff.log"; return 1; }

  TOP=$top "$root/tools/eqcheck_unit.sh" >"$work/eq.log" 2>&1
  python3 "$root/syn/pnr_table.py" "$top" >"$work/summary.txt" 2>&1
  status=$?
  cat "$work/summary.txt"
  return $status
}

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

export -f run_unit
export root time_limit flow_home config
status=0
printf '%s\n' $units | xargs -P "$jobs" -I {} bash -c 'run_unit "$1"' _ {} || status=1

# One table of every unit run
python3 "$root/syn/pnr_table.py" $units || status=1
exit $status
