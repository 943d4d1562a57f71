#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# run.sh
# Apply each mutant to a copy and run its test
# -----------------------------------------------------------------------------

set -uo pipefail

table=${LHN_MUTANT_TABLE:-dv/mutants/mutants.tsv}
work_root=build/mutants
max_waivers=2

if [[ ! -f $table ]]; then
  echo "mutants: no table $table"
  echo "0 passed, 1 failed"
  exit 1
fi

# -----------------------------------------------------------------------------
# Parallel parts
# -----------------------------------------------------------------------------

# Each part runs in its own process; the mutant copies never share a folder
jobs=${LHN_MUTANT_JOBS:-$(( $(nproc) / 2 ))}
if [[ $jobs -gt 1 ]]; then
  parts=$work_root/parts
  rm -rf "$parts"
  mkdir -p "$parts"
  for ((part = 0; part < jobs; part++)); do
    { head -n 1 "$table"; tail -n +2 "$table" | awk -v n="$jobs" -v p="$part" 'NR % n == p'; } \
      >"$parts/$part.tsv"
    LHN_MUTANT_TABLE=$parts/$part.tsv LHN_MUTANT_JOBS=1 bash "$0" >"$parts/$part.log" 2>&1 &
  done

  status=0
  for ((part = 0; part < jobs; part++)); do
    wait -n || status=1
  done

  grep -hvE '^[0-9]+ passed, [0-9]+ failed$' "$parts"/*.log | sort
  total_killed=$(awk '/^[0-9]+ passed, [0-9]+ failed$/ { sum += $1 } END { print sum + 0 }' "$parts"/*.log)
  total_other=$(awk '/^[0-9]+ passed, [0-9]+ failed$/ { sum += $3 } END { print sum + 0 }' "$parts"/*.log)
  total_waivers=$(awk -F '\t' 'NR > 1 && $1 !~ /^#/ && $8 != "" { count++ } END { print count + 0 }' "$table")
  if [[ $total_waivers -gt $max_waivers ]]; then
    echo "mutants: $total_waivers waivers, at most $max_waivers allowed"
    status=1
  fi
  echo "$total_killed passed, $total_other failed"
  exit $status
fi

killed=0
other=0
blocking=0
waivers=0
rows=0

while IFS=$'\t' read -r id unit file line_number old new test_name waiver; do
  [[ -z $id || $id == id || $id == \#* ]] && continue
  rows=$((rows + 1))
  [[ -n ${waiver:-} ]] && waivers=$((waivers + 1))
  copy=$work_root/$id
  log=$work_root/$id.log

  # Fresh copy of the sources the test reads
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy/"

  # The drawn line is found again by its text, nearest its recorded number, since later edits move lines
  found=$(OLD_TEXT="$old" awk -v l="$line_number" '
    { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
    t == ENVIRON["OLD_TEXT"] { d = NR - l; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
    END { print best }' "$copy/$file" 2>/dev/null)
  if [[ -z $found ]]; then
    outcome="line gone"
  else
    line_number=$found
    text=$(sed -n "${line_number}p" "$copy/$file")
    indent=${text%%[![:space:]]*}
    MUTANT_LINE="$indent$new" awk -v l="$line_number" 'NR == l { print ENVIRON["MUTANT_LINE"]; next } { print }' \
      "$file" >"$copy/$file"
    # Lint warnings do not stop a mutant build, so that the test decides
    (cd "$copy" && LHN_SIMS=verilator LHN_TESTS="$test_name" LHN_VERILATOR_EXTRA=-Wno-fatal \
      bash dv/run_tests.sh) >"$log" 2>&1
    status=$(awk -v t="$test_name" '$2 == t && $3 == "verilator" { print $1; exit }' "$log")
    case $status in
      FAIL) outcome=killed ;;
      PASS) outcome=survived ;;
      BUILD-ERROR) outcome=no-build ;;
      TIMEOUT) outcome=timeout ;;
      *) outcome="no result" ;;
    esac
  fi

  if [[ $outcome == killed ]]; then
    killed=$((killed + 1))
  else
    other=$((other + 1))
    if [[ $outcome == survived && -n ${waiver:-} ]]; then
      outcome="survived, waived: $waiver"
    else
      blocking=$((blocking + 1))
    fi
  fi
  printf '%-6s %-10s %-40s %s\n' "$id" "$unit" "$file:$line_number" "$outcome"
done <"$table"

if [[ $waivers -gt $max_waivers ]]; then
  echo "mutants: $waivers waivers, at most $max_waivers allowed"
  blocking=$((blocking + 1))
fi
if [[ $rows -eq 0 ]]; then
  echo "mutants: the table has no rows"
  blocking=$((blocking + 1))
fi

echo "$killed passed, $other failed"
[[ $blocking -eq 0 ]]
