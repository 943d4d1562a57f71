#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run.sh
# Apply each mutant to a copy and run its test
# -----------------------------------------------------------------------------

set -uo pipefail

table=dv/mutants/mutants.tsv
work_root=$PWD/build/mutants
max_waivers=2
jobs=${LHN_JOBS:-$(nproc)}

# The second simulator builds a unit bench in seconds, and every mutant's test
# passes there on the unmutated design
sim=${LHN_MUTANT_SIM:-${LHN_SIM2_NAME:-verilator}}

# -----------------------------------------------------------------------------
# One mutant
# -----------------------------------------------------------------------------

# Writes the mutant's report line to ID.line and its outcome word to ID.outcome
run_one() {
  local id=$1 unit file line_number old new test_name waiver copy log found text indent status outcome
  # Fields are passed on with a separator that is not white space, so that an empty one stays
  IFS=$'\x1f' read -r _ unit file line_number old new test_name waiver \
    < <(awk -F '\t' -v OFS='\x1f' -v id="$id" '$1 == id { $1 = $1; print }' "$table")
  copy=$work_root/$id
  log=$work_root/$id.log

  # Fresh copy of the sources the test reads
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv tools "$copy/"

  # The drawn line is found again by its text, nearest its recorded number, since later edits move lines
  found=$(OLD_TEXT="$old" awk -v l="$line_number" '
    { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
    t == ENVIRON["OLD_TEXT"] { d = NR - l; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$copy/$file" 2>/dev/null)
  if [[ -z $found ]]; then
    outcome=line-gone
  else
    line_number=$found
    text=$(sed -n "${line_number}p" "$copy/$file")
    indent=${text%%[![:space:]]*}
    MUTANT_LINE="$indent$new" awk -v l="$line_number" 'NR == l { print ENVIRON["MUTANT_LINE"]; next } { print }' \
      "$file" >"$copy/$file"

    # Lint warnings do not stop a mutant build, so that the test decides. Any
    # error kills a mutant, so its run ends at the first one rather than
    # logging millions of them until the watchdog.
    (cd "$copy" && LHN_SIMS=$sim LHN_TESTS="$test_name" LHN_JOBS=1 LHN_RUN_LIMIT=300 \
      LHN_VERILATOR_EXTRA=-Wno-fatal LHN_STOP_AT_ERROR=1 bash dv/run_tests.sh) >"$log" 2>&1
    status=$(awk -v t="$test_name" -v s="$sim" '$2 == t && $3 == s { sub(/^known-/, "", $1); print $1; exit }' "$log")
    case $status in
      FAIL) outcome=killed ;;
      PASS) outcome=survived ;;
      BUILD-ERROR) outcome=no-build ;;
      TIMEOUT) outcome=timeout ;;
      *) outcome=no-result ;;
    esac
    [[ $outcome == survived && -n ${waiver:-} ]] && outcome=waived
  fi

  echo "$outcome" >"$work_root/$id.outcome"
  printf '%-6s %-10s %-40s %s\n' "$id" "$unit" "$file:$line_number" \
    "$outcome${waiver:+ (waiver: $waiver)}" >"$work_root/$id.line"
}

if [[ ${1:-} == --one ]]; then
  run_one "$2"
  exit 0
fi

# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------

if [[ ! -f $table ]]; then
  echo "mutants: no table $table"
  echo "0 passed, 1 failed"
  exit 1
fi

rm -rf "$work_root"
mkdir -p "$work_root"
mapfile -t ids < <(awk -F '\t' 'NR > 1 && $1 != "" && $1 !~ /^#/ { print $1 }' "$table")
waivers=$(awk -F '\t' 'NR > 1 && $1 != "" && $1 !~ /^#/ && $8 != "" { count++ } END { print count + 0 }' "$table")

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

if [[ ${#ids[@]} -gt 0 ]]; then
  printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I {} bash "$0" --one {}
fi

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

killed=0
other=0
blocking=0
for id in "${ids[@]}"; do
  outcome=$(cat "$work_root/$id.outcome" 2>/dev/null || echo no-result)
  if [[ -f $work_root/$id.line ]]; then
    cat "$work_root/$id.line"
  else
    printf '%-6s %s\n' "$id" "$outcome"
  fi
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    waived) other=$((other + 1)) ;;
    *)
      other=$((other + 1))
      blocking=$((blocking + 1))
      ;;
  esac
done

# Waivers are counted over the whole table, whatever their rows' outcomes
if [[ $waivers -gt $max_waivers ]]; then
  echo "mutants: $waivers waivers, at most $max_waivers allowed"
  blocking=$((blocking + 1))
fi
if [[ ${#ids[@]} -eq 0 ]]; then
  echo "mutants: the table has no rows"
  blocking=$((blocking + 1))
fi

echo "$killed passed, $other failed"
[[ $blocking -eq 0 ]]
