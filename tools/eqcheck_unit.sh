#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# eqcheck_unit.sh
# Equivalence of one routed unit against its RTL
# -----------------------------------------------------------------------------

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd -P)
cd "$root" || exit 1

top=${TOP:-}
budget=${EQ_BUDGET_S:-1800}
threads=${EQ_THREADS:-2}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
lib_dir=$flow_home/platforms/asap7/lib/NLDM
synth=$root/build/synth/$top
routed=$root/build/pnr/$top/results/asap7/$top/base/6_final.v
work=$root/build/eq/$top

fail() {
  echo "eq $top: FAILED, $*" >&2
  [[ -d $work ]] && echo "equivalence FAILED, $*" >>"$work/summary.txt"
  exit 1
}

[[ -n $top ]] || { echo "eq: name one unit, as in TOP=lhn_atomic" >&2; exit 1; }
command -v eqcheck >/dev/null || fail "eqcheck is not on PATH"
command -v gatesyn >/dev/null || fail "gatesyn is not on PATH"

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

# The stages must come from the synthesis run whose netlist was laid out
[[ -f $routed ]] || fail "no routed netlist $routed"
[[ -f $synth/sources.f ]] || fail "no source list in $synth"
[[ -d $synth/stages ]] || fail "no synthesis stages in $synth, synthesize with SYNTH_STAGES=1"

cell_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_libs=()
for name in $(grep -ho 'fake\(ram7\|regfile\)_[0-9]*x[0-9]*' "$routed" | sort -u); do
  macro_libs+=("$lib_dir/$name.lib")
done
for file in "${cell_libs[@]}" "${macro_libs[@]}"; do
  [[ -f $file ]] || fail "missing library $file"
done

# The checker refuses inputs in its own folder, so they lie one folder below
rm -rf "$work"
mkdir -p "$work/in"
cp "$routed" "$work/in/net.v"
cp -r "$synth/stages" "$work/in/stages"

lib_args=()
for file in "${cell_libs[@]}" "${macro_libs[@]}"; do lib_args+=(--lib "$file"); done

gatesyn ref --top "$top" "${lib_args[@]}" --ignore-assertions \
  --findings "$work/in/findings.txt" -o "$work/in/ref.v" -f "$synth/sources.f" \
  >"$work/ref.log" 2>&1 || fail "the reference was not written, see $work/ref.log"
[[ -s $work/in/ref.v ]] || fail "empty reference"
boxes=$work/in/ref.v.boxes
[[ -f $boxes ]] || : >"$boxes"

# Where the reference holds x (a read past the end of an array, say), the
# netlist may take any value there, as synthesis did
golden_x=free
grep -qE '^(x|undriven|full_case|parallel_case) ' "$work/in/findings.txt" && golden_x=dont_care

# Fill, tap and decap cells have no logic
ignored=$(grep -ho '^\s*\(TAPCELL\|FILLER\|DECAP\)[A-Za-z0-9_]*' "$work/in/net.v" | tr -d ' ' | sort -u |
  paste -sd, -)

# -----------------------------------------------------------------------------
# Job
# -----------------------------------------------------------------------------

quoted_libs=$(printf "'%s', " "${cell_libs[@]}" "${macro_libs[@]}")
{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [${quoted_libs%, }]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  [[ -n $ignored ]] && echo "ignored_cells: [$ignored]"
  echo "budget_wall_s: $budget"
  echo "threads: $threads"
  echo "report_json: 'report.json'"
  echo "log_file: 'eq.log'"
} >"$work/job.yaml"

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

echo "eq $top: job in $work"
start=$SECONDS
(cd "$work" && timeout $((budget + 600)) eqcheck --config job.yaml >run.log 2>&1)
status=$?
elapsed=$((SECONDS - start))

case $status in
  0) verdict=equivalent; [[ $golden_x == dont_care ]] && verdict="equivalent, x don't care" ;;
  1) verdict="NOT equivalent" ;;
  2) verdict="no answer" ;;
  124) verdict="timed out" ;;
  *) verdict="refused or crashed (exit $status)" ;;
esac
{
  printf '%-24s %s\n' top "$top"
  printf '%-24s %s\n' equivalence "$verdict"
  printf '%-24s %s\n' 'run time (s)' "$elapsed"
} >"$work/summary.txt"
cat "$work/summary.txt"
tail -n 5 "$work/run.log"

[[ $status -eq 0 ]]
