#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# gatesyn_synth.sh
# Synthesis of one top with the slow-corner library
# -----------------------------------------------------------------------------

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root" || exit 1

top=${TOP:-lhn_top}
params=${PARAMS:-}
threads=${SYNTH_THREADS:-2}
stages=${SYNTH_STAGES:-}
# High effort for the full top, whose deepest tracker paths miss at the default by some
# tens of ps; an empty value, as the unit layouts give, keeps the default
effort=${SYNTH_EFFORT-high}
# The constraints choose each port budget by the unit
export DESIGN_NAME=$top
time_limit=${SYNTH_TIME_LIMIT:-5400}
sdc=syn/lhn.sdc
out=build/synth/$top

platform=${FLOW_HOME:-/opt/orfs/flow}/platforms/asap7
lib_dir=$platform/lib/NLDM
lef_dir=$platform/lef

fail() {
  echo "synth $top: FAILED, $*" >&2
  [[ -d $out ]] && echo "FAILED, $*" >>"$out/summary.txt"
  exit 1
}

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

# RVT cells at the slow corner, the macros last since the first sets the units
std_libs=(
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
macro_names=$(sed -n 's#.*/\(fake[a-z0-9]*_[0-9]*x[0-9]*\)\.sv$#\1#p' rtl/common/macro_models.f)
[[ -n $macro_names ]] || fail "no macro names in rtl/common/macro_models.f"
macro_libs=()
macro_lefs=()
for name in $macro_names; do
  macro_libs+=("$lib_dir/$name.lib")
  macro_lefs+=("$lef_dir/$name.lef")
done
tech_lef=$lef_dir/asap7_tech_1x_201209.lef
cell_lef=$lef_dir/asap7sc7p5t_28_R_1x_220121a.lef

# Cells that the layout flow bars on this platform
dont_use='*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*'

for file in "${std_libs[@]}" "${macro_libs[@]}" "${macro_lefs[@]}" "$tech_lef" "$cell_lef" \
  "$platform/setRC.tcl" "$sdc"; do
  [[ -f $file ]] || fail "missing input $file"
done
command -v gatesyn >/dev/null || fail "gatesyn is not on PATH"

# Default list: the one that names TOP's own file
if [[ -n ${LIST:-} ]]; then
  lists=${LIST//+/ }
elif [[ $top == lhn_top ]]; then
  lists=rtl/lhn_top.f
else
  lists=$(grep -l "/$top\.sv\$" rtl/*/*.f rtl/*.f 2>/dev/null | grep -v '_chk\.f$' | head -n 1)
  [[ -n $lists ]] || fail "no file list names $top.sv, give LIST"
fi

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

declare -A seen
sources=()
defines=()
includes=()

# Expands one list into sources, defines and include folders
expand_list() {
  local list=$1 line index word
  local -a words items
  [[ -f $list ]] || fail "missing file list $list"
  while IFS= read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=${line%%#*}
    read -ra words <<<"$line"
    for ((index = 0; index < ${#words[@]}; index++)); do
      word=${words[index]}
      case $word in
        -f)
          index=$((index + 1))
          expand_list "${words[index]:-}"
          ;;
        -F)
          index=$((index + 1))
          expand_list "$(dirname "$list")/${words[index]:-}"
          ;;
        +define+*)
          IFS=+ read -ra items <<<"${word#+define+}"
          defines+=("${items[@]}")
          ;;
        +incdir+*)
          IFS=+ read -ra items <<<"${word#+incdir+}"
          includes+=("${items[@]}")
          ;;
        *.sv | *.v)
          [[ -f $word ]] || fail "$list names the missing file $word"
          if [[ -z ${seen[$word]:-} ]]; then
            seen[$word]=1
            sources+=("$word")
          fi
          ;;
        *)
          fail "$list: cannot read the word '$word'"
          ;;
      esac
    done
  done <"$list"
}

# The shared package and the common library with its macro mapping come first
if [[ -f rtl/pkg/lhn_pkg.sv ]]; then
  seen[rtl/pkg/lhn_pkg.sv]=1
  sources+=(rtl/pkg/lhn_pkg.sv)
fi
for list in rtl/common/macros.f rtl/common/common.f $lists; do
  expand_list "$list"
done
[[ ${#sources[@]} -gt 0 ]] || fail "no sources"

# -----------------------------------------------------------------------------
# Synthesis script
# -----------------------------------------------------------------------------

rm -rf "$out"
mkdir -p "$out"

# Sources as read, for the equivalence reference
{
  for item in "${defines[@]}"; do echo "+define+$item"; done
  for item in "${includes[@]}"; do echo "+incdir+$item"; done
  printf '%s\n' "${sources[@]}"
} >"$out/sources.f"

stage_option=
[[ -n $stages ]] && stage_option="-stages {$out/stages}"

read_options=(-top "$top" -ignore_assertions)
for item in "${defines[@]}"; do read_options+=(-define "$item"); done
for item in "${includes[@]}"; do read_options+=(-include "$item"); done
for item in $params; do read_options+=(-parameter "$item"); done

{
  echo "set_thread_count $threads"
  for file in "${std_libs[@]}" "${macro_libs[@]}"; do echo "read_liberty {$file}"; done
  echo "set_dont_use {$dont_use}"
  echo "read_lef -tech {$tech_lef}"
  echo "read_lef -library {$cell_lef}"
  for file in "${macro_lefs[@]}"; do echo "read_lef -library {$file}"; done
  echo "flow_source {$platform/setRC.tcl}"
  echo "set_design_rules -same_polarity"
  echo "set_reset_inputs rst_n"
  echo "read_rtl ${read_options[*]} {${sources[*]}}"
  echo "read_sdc {$sdc}"
  echo "synthesize${effort:+ -effort $effort} $stage_option"
  echo "report_results > {$out/results.rpt}"
  echo "report_estimate -path_count 12 > {$out/estimate.rpt}"
  echo "report_checks -path_count 1 > {$out/worst_path.rpt}"
  echo "report_checks -path_count 50 -format end > {$out/endpoints.rpt}"
  echo "report_cell_usage > {$out/cells.rpt}"
  echo "report_memories > {$out/memories.rpt}"
  echo "report_check_types > {$out/design_rules.rpt}"
  echo "report_self_check > {$out/self_check.rpt}"
  echo "set latch_file [open {$out/latches.rpt} w]"
  echo "set latches [all_registers -level_sensitive -cells]"
  echo "puts \$latch_file \"latches [llength \$latches]\""
  echo "foreach cell \$latches { puts \$latch_file [get_full_name \$cell] }"
  echo "close \$latch_file"
  echo "write_netlist {$out/$top.v}"
} >"$out/synth.tcl"

# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------

echo "synth $top: ${#sources[@]} sources from $lists${params:+, $params}"
start=$SECONDS
timeout "$time_limit" gatesyn "$out/synth.tcl" >"$out/synth.log" 2>&1
status=$?
elapsed=$((SECONDS - start))
[[ $status -eq 124 ]] && fail "timed out after $time_limit s, see $out/synth.log"
if [[ $status -ne 0 ]]; then
  grep -E '^ERROR' "$out/synth.log" | head -n 20 >&2
  fail "synthesis exited with $status, see $out/synth.log"
fi
[[ -s $out/$top.v ]] || fail "no netlist written"

# An SDC line that did not run is a fault, but for the clock of a top without one
sdc_faults=$(grep -E 'SDC-002' "$out/synth.log" |
  grep -vE 'get_ports: nothing is named clk$|create_clock: no source was found' || true)
[[ -z $sdc_faults ]] || { echo "$sdc_faults" >&2; fail "constraints did not run"; }
clocked=1
grep -q 'get_ports: nothing is named clk$' "$out/synth.log" && clocked=0

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

field() {
  sed -n "s/^$1 //p" "$out/results.rpt" | head -n 1
}

cells=$(field cells)
registers=$(field registers)
area=$(field area)
slack=$(field 'worst slack')
tns=$(field 'total negative slack')
latches=$(sed -n 's/^latches //p' "$out/latches.rpt")
for name in cells registers area slack tns latches; do
  [[ -n ${!name} ]] || fail "report section '$name' is missing"
done
[[ -s $out/worst_path.rpt && -s $out/cells.rpt && -s $out/estimate.rpt ]] ||
  fail "a report file is empty"

# Worst twelve paths in the layout estimate, which counts placement,
# the clock tree and the buffers that layout adds
awk '
  function close_path() {
    if (inside) print path_slack, path_start, path_end, cells - 1
    inside = 0
  }
  /^Path from / {
    close_path()
    sub(/:$/, "", $5)
    path_start = $3; path_end = $5; path_slack = $NF; cells = 0; inside = 1
    next
  }
  inside && $1 == "arrival" { next }
  inside && $1 ~ /^[0-9.-]+$/ { cells++; next }
  { close_path() }
  END { close_path() }' "$out/estimate.rpt" | sort -g >"$out/paths.txt"
read -r estimate_slack startpoint endpoint levels <"$out/paths.txt"
grep -qF '[FLOW-040]' "$out/synth.log" || fail "no result note (FLOW-040) in the log"
out_of_reach=$(grep -F '[FLOW-042]' "$out/synth.log" | head -n 1)
grep -E '^Warning' "$out/synth.log" | sort -u >"$out/warnings.txt"
warning_codes=$(sed -nE 's/^Warning: \[([A-Z]+-[0-9]+)\].*/\1/p' "$out/warnings.txt" | sort | uniq -c |
  awk '{ printf "%s%s x%s", (NR > 1 ? ", " : ""), $2, $1 }')

# Worst path with ideal clocks and unbuffered wires, before any repair
ideal_end=$(sed -n 's/^Endpoint \([^,]*\), slack.*/\1/p' "$out/worst_path.rpt" | head -n 1)
ideal_start=$(sed -n 's/^Startpoint \([^,]*\),.*/\1/p' "$out/worst_path.rpt" | head -n 1)
ideal_levels=$(grep -E ' -> ' "$out/worst_path.rpt" | grep -cvE '/(CLK|clk) -> ')

negative=0
if [[ -n $estimate_slack ]]; then
  awk -v s="$estimate_slack" 'BEGIN { exit !(s + 0 < 0) }' && negative=1
  [[ $negative -eq 1 && ( -z $startpoint || -z $endpoint ) ]] &&
    fail "negative slack without a reported path"
elif [[ $clocked -eq 1 ]]; then
  fail "the layout estimate reports no path"
fi
verdict=met
[[ $negative -eq 1 ]] && verdict=VIOLATED

{
  printf '%-24s %s\n' top "$top"
  printf '%-24s %s\n' lists "$lists"
  printf '%-24s %s\n' parameters "${params:-defaults}"
  printf '%-24s %s\n' period "2083 ps"
  printf '%-24s %s\n' cells "$cells"
  printf '%-24s %s\n' registers "$registers"
  printf '%-24s %s\n' latches "$latches"
  printf '%-24s %s\n' 'area (um2)' "$area"
  printf '%-24s %s\n' 'setup slack (ps)' "${estimate_slack:-none}"
  printf '%-24s %s\n' 'worst path start' "${startpoint:-none}"
  printf '%-24s %s\n' 'worst path end' "${endpoint:-none}"
  printf '%-24s %s\n' 'logic levels' "${levels:-none}"
  printf '%-24s %s\n' 'unbuffered slack (ps)' "$slack, total $tns"
  printf '%-24s %s\n' 'unbuffered path' "$ideal_start -> $ideal_end, $ideal_levels levels"
  [[ -n $out_of_reach ]] && printf '%-24s %s\n' clock 'out of reach (FLOW-042)'
  printf '%-24s %s\n' warnings "${warning_codes:-none}"
  awk '$1 + 0 < 0 { printf "%-24s %s -> %s, %s levels, slack %s\n", "failing path", $2, $3, $4, $1 }' \
    "$out/paths.txt"
  printf '%-24s %s\n' timing "$verdict"
  printf '%-24s %s\n' 'run time (s)' "$elapsed"
} >"$out/summary.txt"

cat "$out/summary.txt"
exit 0
