#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# mutants.sh
# Planted faults that the formal jobs must catch
# -----------------------------------------------------------------------------

set -uo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/formal/mutants.tsv
work=$root/build/formal_mutants
drop_invariants=0
suffix=""
only=""

# Usage
#   dv/formal/mutants.sh [--properties-only] [ID...]
# With --properties-only the checker's induction invariants are removed from
# the run, so a kill shows that a rule itself fails and not only an invariant
while [[ $# -gt 0 ]]; do
  case $1 in
    --properties-only)
      drop_invariants=1
      suffix=_properties
      ;;
    *) only="$only $1" ;;
  esac
  shift
done

status=0
mkdir -p "$work"

while IFS=$'\t' read -r id job file line old new depth; do
  [[ $id == id ]] && continue
  if [[ -n $only && " $only " != *" $id "* ]]; then
    continue
  fi

  # Copy of the sources with the fault on its line
  copy=$work/$id$suffix
  rm -rf "$copy"
  mkdir -p "$copy/dv"
  cp -r "$root/rtl" "$copy/rtl"
  cp -r "$root/dv/formal" "$copy/dv/formal"
  drawn=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//')
  if [[ $drawn != "$old" ]]; then
    printf '%-4s %-10s %s\n' "$id" line-gone "$file:$line"
    status=1
    continue
  fi
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
  NEW_LINE="$indent$new" LINE="$line" python3 - "$copy/$file" <<'PYTHON'
import os
import sys
path = sys.argv[1]
lines = open(path).read().split("\n")
lines[int(os.environ["LINE"]) - 1] = os.environ["NEW_LINE"]
open(path, "w").write("\n".join(lines))
PYTHON

  # The job as a bounded check from reset, so a kill is a trace and not an
  # unproved induction step. Writing the trace of the whole unit as VCD took
  # minutes, so only the witness files are kept.
  sed -e "s/^mode prove/mode bmc\nvcd off/" -e "s/^depth .*/depth $depth/" \
    "$copy/dv/formal/$job.sby" >"$copy/$job.sby"
  if [[ $drop_invariants -eq 1 ]]; then
    sed -i "s/^prep -top \(.*\)/prep -top \1\nchformal -remove *\/*a_inv_*/" "$copy/$job.sby"
  fi

  (cd "$copy" && sby -f -d run "$job.sby" >run.log 2>&1)
  verdict=$(awk '{ print $1 }' "$copy/run/status" 2>/dev/null)
  failed=$(sed -n 's/.*summary: *failed assertion [^ ]*\.\([^. ]*\) at .* step \([0-9]*\)$/\1 (step \2)/p' \
    "$copy/run.log" | sort -u | tr '\n' ' ')
  if [[ $verdict == FAIL ]]; then
    printf '%-4s %-10s %s\n' "$id" killed "$failed"
  else
    printf '%-4s %-10s %s\n' "$id" "survived" "${verdict:-ERROR} $copy/run.log"
    status=1
  fi
done <"$table"

exit $status
