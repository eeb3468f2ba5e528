#!/usr/bin/env bash
# draw mutant lines for one unit and append rows to the table
# usage: draw.sh UNIT TEST COUNT FILE...
set -euo pipefail

table="$(dirname "$0")/mutants.tsv"
unit=$1
test_name=$2
count=$3
shift 3

# fixed operator list, tried in this order on each drawn line
operators=(
  's/ == / != /'
  's/ != / == /'
  's/ \&\& / || /'
  's/ || / \&\& /'
  "s/1'b1/1'b0/"
  "s/1'b0/1'b1/"
  's/ >= / > /'
  's/ < / <= /'
  's/ > / >= /'
  's/ + / - /'
  's/ - / + /'
  's/ & / | /'
  's/ | / \& /'
  's/(!\([a-z_]\)/(\1/'
  's/ ~/ /'
)

# candidate lines: logic statements, no declarations, comments or includes
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in "$@"; do
  grep -nE '(==|!=|&&|\|\||1.b[01]|>=| < | > | \+ | - | & | \| |\(!| ~)' "$file" \
    | grep -vE '^[0-9]+:\s*(//|`|localparam|parameter|input|output|wire|reg|integer|genvar)' | grep -vE 'rst_n|for \(' \
    | sed "s|^|$file:|" >>"$candidates"
done

# the draw is repeatable: shuf reads a fixed byte stream seeded by the unit name
seed_stream() { yes "aw-mutant-$unit-$1" | head -c 1048576; }
control_pattern='(if \(|case|state|valid|ready|_en\b|take|busy|done|kill|hold|grant|pop|push)'
last_id=$(grep -o '^M[0-9]*' "$table" 2>/dev/null | tr -d M | sort -n | tail -n 1)
next_id=$((10#${last_id:-0} + 1))

# lines already in the table are never drawn again
if [ -s "$table" ]; then
  grep '^M' "$table" | cut -f4,6 | while IFS=$'\t' read -r drawn_file drawn_text; do
    printf '%s\t%s\n' "$drawn_file" "$drawn_text"
  done >"$candidates.drawn"
  while IFS= read -r row; do
    file=${row%%:*}
    rest=${row#*:}
    text=$(printf '%s' "${rest#*:}" | sed 's/^[[:space:]]*//')
    grep -qxF "$(printf '%s\t%s' "$file" "$text")" "$candidates.drawn" || printf '%s\n' "$row"
  done <"$candidates" >"$candidates.fresh"
  mv "$candidates.fresh" "$candidates"
  rm -f "$candidates.drawn"
fi

# half the draw from control lines, the rest from data lines, unless KIND
# asks for one kind to keep the table balanced
control_count=$(((count + 1) / 2))
case "${KIND:-}" in
  control) control_count=$count ;;
  data) control_count=0 ;;
esac
data_count=$((count - control_count))
{
  grep -E "$control_pattern" "$candidates" | shuf -n "$control_count" --random-source=<(seed_stream control) \
    | sed 's/^/control\t/'
  grep -vE "$control_pattern" "$candidates" | shuf -n "$data_count" --random-source=<(seed_stream data) \
    | sed 's/^/data\t/'
} | while IFS=$'\t' read -r kind row; do
  file=${row%%:*}
  rest=${row#*:}
  line=${rest%%:*}
  old=${rest#*:}
  new=$old
  for op in "${operators[@]}"; do
    new=$(printf '%s\n' "$old" | sed "$op")
    [ "$new" != "$old" ] && break
  done
  [ "$new" != "$old" ] || continue
  printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$unit" "$kind" "$file" "$line" \
    "$(printf '%s' "$old" | sed 's/^[[:space:]]*//')" "$(printf '%s' "$new" | sed 's/^[[:space:]]*//')" \
    "$test_name" >>"$table"
  next_id=$((next_id + 1))
done
