#!/bin/bash
# -----------------------------------------------------------------------------
# draw.sh
# Draw mutant lines across units and append them to the table
# -----------------------------------------------------------------------------
#
# Usage: draw.sh SEED COUNT UNIT:TEST[:FILES] [UNIT:TEST[:FILES] ...]
# FILES is a comma-separated list of globs within the unit's folder, every
# file when it is left out.
# Lines are drawn with shuf from the unit's RTL (checkers excluded), half of
# them from control lines and half from datapath lines, and each gets the
# operator drawn from those of the fixed list that apply to it. Rows are appended to
# table.tsv and never rewritten.

set -euo pipefail
cd "$(dirname "$0")/../.."

seed=$1
count=$2
shift 2
table=dv/mutants/table.tsv

# Fixed operator list: old, new
operators=(
  "==->!="
  "!=->=="
  "&&->||"
  "||->&&"
  " < -> <= "
  " > -> >= "
  " + -> - "
  " - -> + "
  "1'b1->1'b0"
  "1'b0->1'b1"
  "'0->'1"
  "!->"
  "~->"
)

control_pattern='if \(|case|valid|ready|start|done|state|busy|full|empty|stall|abort'

[ -f "$table" ] || printf "id\tunit\tfile\tline\tclass\told\tnew\ttest\n" > "$table"
next_id=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed "s/^0*//") + 1 ))

random_source() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt < /dev/zero 2> /dev/null
}

candidates() {
  local unit=$1
  local paths=()
  local globs
  local glob
  IFS=, read -ra globs <<< "$2"
  for glob in "${globs[@]}"; do
    # shellcheck disable=SC2206
    paths+=(rtl/"$unit"/$glob)
  done
  grep -nH -E '(==|!=|&&|\|\|| < | > | \+ | - |1'"'"'b[01]|'"'"'0|!|~)' "${paths[@]}" \
    | grep -v '_chk\.sv:' \
    | grep -v -E ':[0-9]+:\s*(//|localparam|parameter|input|output|logic|typedef|import|module|`)' \
    | grep -v -E ':[0-9]+:.*\bfor \(genvar'
}

per_unit=$(( (count + $# - 1) / $# ))
for spec in "$@"; do
  unit=${spec%%:*}
  test=${spec#*:}
  files='*.sv'
  if [[ "$test" == *:* ]]; then
    files=${test#*:}
    test=${test%%:*}
  fi
  for class in control data; do
    want=$(( per_unit / 2 ))
    [ "$class" = control ] && want=$(( per_unit - per_unit / 2 ))
    if [ "$class" = control ]; then
      pool=$(candidates "$unit" "$files" | grep -E "$control_pattern" || true)
    else
      pool=$(candidates "$unit" "$files" | grep -v -E "$control_pattern" || true)
    fi
    [ -n "$pool" ] || continue
    echo "$pool" | shuf --random-source=<(random_source "$seed-$unit-$class") -n "$want" |
    while IFS= read -r hit; do
      file=${hit%%:*}
      rest=${hit#*:}
      line=${rest%%:*}
      text=${rest#*:}
      applicable=()
      for pair in "${operators[@]}"; do
        [[ "$text" == *"${pair%%->*}"* ]] || continue
        # The run removes the first ! of the line, which must not be that of a !=
        [[ "${pair%%->*}" == "!" ]] && ! grep -q -E '^[^!]*![^=]' <<< "$text" && continue
        applicable+=("$pair")
      done
      [ ${#applicable[@]} -gt 0 ] || continue
      pair=$(printf '%s\n' "${applicable[@]}" |
        shuf --random-source=<(random_source "$seed-$file-$line") -n 1)
      old=${pair%%->*}
      new=${pair#*->}
      printf "M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n" "$next_id" "$unit" "$file" "$line" \
        "$class" "$old" "$new" "$test" >> "$table"
      next_id=$(( next_id + 1 ))
    done
    next_id=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sort -n | tail -1 | sed "s/^0*//") + 1 ))
  done
done
