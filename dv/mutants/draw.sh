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

# candidate lines: logic statements, no declarations, comments or includes.
# A parameter declaration may run over several lines, and its later lines are
# left out with its first.
candidates=$(mktemp)
trap 'rm -f "$candidates"' EXIT
for file in "$@"; do
  perl -ne '
    my $continued = $declaration;
    $declaration = 1 if /^\s*(localparam|parameter)\b/;
    $declaration = 0 if $declaration && /[;,]\s*(\/\/.*)?$/;
    print "$.:$_" unless $continued;
  ' "$file" | grep -E '^[0-9]+:.*(==|!=|&&|\|\||1.b[01]|>=| < | > | \+ | - | & | \| |\(!| ~)' \
    | grep -vE '^[0-9]+:\s*(//|`|localparam|parameter|input|output|wire|reg|integer|genvar)' | grep -vE 'rst_n|for \(' \
    | sed "s|^|$file:|" >>"$candidates"
done

# a line whose text stands more than once in its file is not drawn, because
# the row could not be found again once the line moves
perl -i -ne '
  my ($file, $text) = /^([^:]+):\d+:(.*)$/;
  sub squeeze { my $t = shift; $t =~ s/^\s+//; $t =~ s/\s+$//; $t =~ s/\s+/ /g; return $t; }
  if (!exists $count{$file}) {
    open(my $in, "<", $file) or die "draw: $file: $!";
    while (my $line = <$in>) { $count{$file}{squeeze($line)}++; }
    close($in);
  }
  print if $count{$file}{squeeze($text)} == 1;
' "$candidates"

# the draw is repeatable: shuf reads a fixed byte stream seeded by the unit name
seed_stream() { yes "aw-mutant-$unit-$1" | head -c 1048576; }
control_pattern='(if \(|case|state|valid|ready|_en\b|take|busy|done|kill|hold|grant|pop|push)'
# ids of retired rows are never given again
retired="$(dirname "$0")/retired.tsv"
last_id=$(cat "$table" "$retired" 2>/dev/null | grep -o '^M[0-9]*' | tr -d M | sort -n | tail -n 1)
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
control_lines=$(grep -cE "$control_pattern" "$candidates" || true)
data_lines=$(grep -cvE "$control_pattern" "$candidates" || true)
if [ "$control_lines" -lt "$control_count" ] || [ "$data_lines" -lt "$data_count" ]; then
  echo "draw: $unit has $control_lines control and $data_lines data lines for $control_count and $data_count rows" >&2
  exit 1
fi
{
  if [ "$control_count" -gt 0 ]; then
    grep -E "$control_pattern" "$candidates" | shuf -n "$control_count" --random-source=<(seed_stream control) \
      | sed 's/^/control\t/'
  fi
  if [ "$data_count" -gt 0 ]; then
    grep -vE "$control_pattern" "$candidates" | shuf -n "$data_count" --random-source=<(seed_stream data) \
      | sed 's/^/data\t/'
  fi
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
