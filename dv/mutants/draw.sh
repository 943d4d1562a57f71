#!/usr/bin/env bash
# -----------------------------------------------------------------------------
# draw.sh
# Draw one-line RTL faults for a unit into the mutant table
# -----------------------------------------------------------------------------

set -euo pipefail

if [[ $# -lt 4 ]]; then
  echo "usage: dv/mutants/draw.sh UNIT TEST COUNT RTL_FILE..." >&2
  exit 2
fi

unit=$1
test_name=$2
count=$3
shift 3
files=("$@")
table=${LHN_MUTANT_TABLE:-dv/mutants/mutants.tsv}

# -----------------------------------------------------------------------------
# Fault operators, tried in this order from a start that moves with the row
# -----------------------------------------------------------------------------

operators=(eq_to_ne ne_to_eq and_to_or or_to_and lt_to_le gt_to_ge inc_to_dec dec_to_inc
  drop_not flip_zero flip_one and_to_bitor or_to_bitand swap_q_d)
patterns=(' == ' ' != ' ' && ' ' \|\| ' ' < ' ' > ' ' \+ 1' ' - 1' '!([^=]|$)' "1'b0" "1'b1"
  ' & ' ' \| ' '[A-Za-z0-9_]+_q([^A-Za-z0-9_]|$)')
edits=('s/ == / != /' 's/ != / == /' 's/ \&\& / || /' 's/ \|\| / \&\& /' 's/ < / <= /'
  's/ > / >= /' 's/ \+ 1/ - 1/' 's/ - 1/ + 1/' 's/!([^=]|$)/\1/' "s/1'b0/1'b1/" "s/1'b1/1'b0/"
  's/ & / | /' 's/ \| / \& /' '')

# Lines that hold logic, not declarations, comments or instance ports
skip_pattern='^\s*($|//|`|for\s*\(|module|endmodule|input|output|inout|logic|wire|reg|parameter|localparam|typedef|import|package|endpackage|function|endfunction|task|endtask|genvar|begin|end|else\s*(begin)?$|endcase|default:\s*begin|always|initial|bind|assert|a_[a-z_]+\s*:|\$error|\.|\)|\w+\s*#?\s*\(\s*$)'
control_pattern='(^|[^A-Za-z0-9_])(if|case)\s*\(|state|_en([^A-Za-z0-9_]|$)|enable|valid|ready'

# Deterministic byte stream for shuf
random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt </dev/zero 2>/dev/null
}

# Sets mutated to the line with operator index applied, or empty
apply_operator() {
  local index=$1 file=$2 text=$3 name base left right
  mutated=
  grep -Eq -- "${patterns[$index]}" <<<"$text" || return 0
  if [[ ${operators[$index]} == swap_q_d ]]; then
    # Only a read right of the first '=' swaps, so no register loses its driver
    [[ $text == *=* ]] || return 0
    left=${text%%=*}
    right=${text#*=}
    name=$(grep -Eo '[A-Za-z0-9_]+_q([^A-Za-z0-9_]|$)' <<<"$right" | head -n 1 | grep -Eo '^[A-Za-z0-9_]+' || true)
    [[ -n $name ]] || return 0
    base=${name%_q}
    grep -Eq "(^|[^A-Za-z0-9_])${base}_d([^A-Za-z0-9_]|$)" "$file" || return 0
    mutated="$left=$(sed -E "s/(^|[^A-Za-z0-9_])${name}([^A-Za-z0-9_]|$)/\1${base}_d\2/" <<<"$right")"
  else
    mutated=$(sed -E "${edits[$index]}" <<<"$text")
  fi
  [[ $mutated != "$text" ]] || mutated=
}

# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------

if [[ ! -f $table ]]; then
  printf 'id\tunit\tfile\tline\told\tnew\ttest\twaiver\n' >"$table"
fi

control=()
other=()
for file in "${files[@]}"; do
  [[ -f $file ]] || { echo "draw: no file $file" >&2; exit 1; }
  line_number=0
  while IFS= read -r text || [[ -n $text ]]; do
    line_number=$((line_number + 1))
    grep -Eq -- "$skip_pattern" <<<"$text" && continue
    if awk -F'\t' -v f="$file" -v l="$line_number" '$3 == f && $4 == l { found = 1 } END { exit !found }' "$table"; then
      continue
    fi
    # Operators are tried on the line as it is stored, without indentation
    text=$(sed -E 's/^\s+//; s/\s+$//' <<<"$text")
    usable=0
    for index in "${!operators[@]}"; do
      apply_operator "$index" "$file" "$text"
      [[ -n $mutated ]] && { usable=1; break; }
    done
    [[ $usable == 1 ]] || continue
    if grep -Eq -- "$control_pattern" <<<"$text"; then
      control+=("$file:$line_number")
    else
      other+=("$file:$line_number")
    fi
  done <"$file"
done

# Half from control lines, the shortfall of either half taken from the other
if [[ $((${#control[@]} + ${#other[@]})) -lt $count ]]; then
  echo "draw: $unit has $((${#control[@]} + ${#other[@]})) usable lines, too few for $count" >&2
  exit 1
fi
# LHN_MUTANT_CONTROL sets the control share of this draw, to keep the whole table at half
control_count=${LHN_MUTANT_CONTROL:-$(((count + 1) / 2))}
[[ ${#control[@]} -lt $control_count ]] && control_count=${#control[@]}
other_count=$((count - control_count))
if [[ ${#other[@]} -lt $other_count ]]; then
  other_count=${#other[@]}
  control_count=$((count - other_count))
fi
echo "draw: $unit, $control_count of ${#control[@]} control lines and $other_count of ${#other[@]} other lines"

# -----------------------------------------------------------------------------
# Draw and append
# -----------------------------------------------------------------------------

rows=$(($(wc -l <"$table") - 1))
seed="lisburn-mutants-$unit-$rows"

# Rows whose line is gone leave the table, so a new id follows the highest one
last_id=$(awk -F'\t' 'NR > 1 { sub(/^M/, "", $1); if ($1 + 0 > last) last = $1 + 0 } END { print last + 0 }' "$table")
mapfile -t drawn < <(
  if [[ $control_count -gt 0 ]]; then
    printf '%s\n' "${control[@]}" | shuf -n "$control_count" --random-source=<(random_source "$seed-control")
  fi
  if [[ $other_count -gt 0 ]]; then
    printf '%s\n' "${other[@]}" | shuf -n "$other_count" --random-source=<(random_source "$seed-other")
  fi
)

for site in "${drawn[@]}"; do
  file=${site%:*}
  line_number=${site##*:}
  text=$(sed -n "${line_number}p" "$file")
  old=$(sed -E 's/^\s+//; s/\s+$//' <<<"$text")
  rows=$((rows + 1))
  last_id=$((last_id + 1))
  id=$(printf 'M%03d' "$last_id")
  for step in "${!operators[@]}"; do
    index=$(((rows + step) % ${#operators[@]}))
    apply_operator "$index" "$file" "$old"
    [[ -n $mutated ]] && break
  done
  printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$id" "$unit" "$file" "$line_number" "$old" "$mutated" \
    "$test_name" >>"$table"
  echo "$id $file:$line_number ${operators[$index]}: $old  ->  $mutated"
done
