#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# equiv.sh
# Prove a waived mutant equivalent with eqy
# -----------------------------------------------------------------------------

set -uo pipefail

table=dv/mutants/mutants.tsv
id=${1:?usage: equiv.sh ID}
job=dv/mutants/$id.eqy
copy=build/mutants/equiv/$id

if [[ ! -f $job ]]; then
  echo "$id: no equivalence job $job"
  exit 1
fi

IFS=$'\x1f' read -r _ _ file line_number old new _ < <(awk -F '\t' -v OFS='\x1f' -v id="$id" '$1 == id { $1 = $1; print }' "$table")
if [[ -z ${file:-} ]]; then
  echo "$id: no row in $table"
  exit 1
fi

# Mutated copy of the one file, with the line found as run.sh finds it
rm -rf "$copy"
mkdir -p "$copy/$(dirname "$file")"
found=$(OLD_TEXT="$old" awk -v l="$line_number" '
  { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
  t == ENVIRON["OLD_TEXT"] { d = NR - l; if (d < 0) d = -d; if (best == "" || d < bestd) { best = NR; bestd = d } }
  END { print best }' "$file")
if [[ -z $found ]]; then
  echo "$id: line-gone"
  exit 1
fi
text=$(sed -n "${found}p" "$file")
indent=${text%%[![:space:]]*}
MUTANT_LINE="$indent$new" awk -v l="$found" 'NR == l { print ENVIRON["MUTANT_LINE"]; next } { print }' \
  "$file" >"$copy/$file"

# Only a full proof of every partition counts
eqy -f -j "${LHN_JOBS:-2}" -d "$copy/eqy" "$job" >"$copy/eqy.log" 2>&1
if grep -q 'DONE (PASS, rc=0)' "$copy/eqy.log"; then
  echo "$id: equivalent"
  exit 0
fi
echo "$id: not proved equivalent, see $copy/eqy.log"
exit 1
