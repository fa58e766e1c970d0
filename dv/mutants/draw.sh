#!/usr/bin/env bash
# Draws mutant lines for one unit and appends them to mutants.tsv with an empty test column.
# usage: draw.sh UNIT COUNT SEED FILE...
set -euo pipefail
unit=$1 count=$2 seed=$3
shift 3
table=$(dirname "$0")/mutants.tsv

# Fixed operator list, tried in this order on each drawn line
operators=(
  '==#!='
  '!=#=='
  '&&#||'
  '||#&&'
  '>=#>'
  '<=#<'
  ' < # <= '
  ' > # >= '
  "1'b1#1'b0"
  "1'b0#1'b1"
  ' + # - '
  ' - # + '
  '!#'
  '~#'
)
control_words='valid|ready|full|empty|enable|fire|hit|match|state|count|ptr|pointer|busy|flush|clear|free|alloc|accepted|drop|end|tick|sticky|level'

next_id=$(awk -F'\t' 'NR > 1 { n = substr($1, 2) + 0; if (n > top) top = n } END { print top + 1 }' "$table")

candidates() {
  # Logic lines only: skip comments, declarations, assertions and port lists
  awk -v unit="$unit" '
    /ifndef SYNTHESIS/ { skip = 1 } /endif/ { skip = 0 }
    !skip && /(==|!=|&&|\|\||>=|<=| < | > |1.b[01]| \+ | - |!|~)/ &&
    !/^[[:space:]]*\/\// && !/^[[:space:]]*(input|output|logic|localparam|parameter|typedef|import|module|assert|a_|for[[:space:]]*\()/ {
      print FILENAME ":" FNR
    }' "$@"
}

pick() {
  shuf --random-source=<(yes "$seed") <<< "$1"
}

mutate() {
  # Prints the first operator fault that applies to the line, or nothing
  local text=$1 op old new
  for op in "${operators[@]}"; do
    old=${op%%#*} new=${op#*#}
    [[ "$text" == *"$old"* ]] || continue
    if [[ $old == '<=' && "$text" =~ $assignment ]]; then
      continue
    fi
    printf '%s' "${text/"$old"/"$new"}"
    return
  done
}

draw_pool() {
  local pool=$1 want=$2 file line text kind mutated
  [[ $want -gt 0 ]] || return 0
  while IFS=: read -r file line; do
    text=$(sed -n "${line}p" "$file" | sed 's/^[[:space:]]*//')
    mutated=$(mutate "$text")
    [[ -n "$mutated" && "$mutated" != "$text" ]] || continue
    # A line already in the table is not drawn again
    awk -F'\t' -v f="$file" -v o="$text" '$4 == f && $6 == o { found = 1 } END { exit !found }' \
      "$table" && continue
    kind=data
    grep -Eqi "$control_words" <<< "$text" && kind=control
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t\n' "$next_id" "$unit" "$kind" "$file" "$line" "$text" "$mutated" >> "$table"
    next_id=$(( next_id + 1 ))
    want=$(( want - 1 ))
    [[ $want -gt 0 ]] || break
  done < <(pick "$pool")
}

assignment='(^|\)[[:space:]]*)[A-Za-z_][A-Za-z0-9_]*(\[[^]]*\])*(\.[A-Za-z_][A-Za-z0-9_]*)*[[:space:]]*<='
all=$(candidates "$@")
control=$(while IFS=: read -r file line; do
  sed -n "${line}p" "$file" | grep -Eqi "$control_words" && echo "$file:$line"
done <<< "$all" || true)
data=$(grep -vxF -f <(printf '%s\n' "$control") <<< "$all" || true)

half=$(( (count + 1) / 2 ))
draw_pool "$control" "$half"
draw_pool "$data" "$(( count - half ))"
