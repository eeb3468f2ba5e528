#!/usr/bin/env bash
# print a source file with one row of the mutant table applied and its module
# renamed to NAME_id, for a miter against the original
# usage: mutate.sh TABLE ID FILE
set -euo pipefail

table=$1
id=$2
file=$3

row=$(grep -P "^$id\t" "$table") || { echo "mutate: no row $id" >&2; exit 1; }
IFS=$'\t' read -r _ _ _ path line old new _ <<<"$row"
[ "$(basename "$path")" = "$(basename "$file")" ] || { echo "mutate: $id changes $path" >&2; exit 1; }

# the row's line, or else the one line that still holds its text; runs of
# blanks are compared as one, because the formatter may have realigned it
norm() { sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]\+/ /g'; }
want=$(printf '%s' "$old" | norm)
if [ "$(sed -n "${line}p" "$file" | norm)" != "$want" ]; then
  moved=$(norm <"$file" | grep -nxF -- "$want" | cut -d: -f1 || true)
  if [ "$(printf '%s\n' "$moved" | grep -c .)" -ne 1 ]; then
    echo "mutate: the line of $id is gone from $file" >&2
    exit 1
  fi
  line=$moved
fi
echo "mutate: $id at $file:$line" >&2

suffix=$(printf '%s' "$id" | tr '[:upper:]' '[:lower:]')
NEW_LINE="$new" LINE="$line" SUFFIX="$suffix" perl -pe '
  if ($. == $ENV{LINE}) { my ($indent) = /^(\s*)/; $_ = "$indent$ENV{NEW_LINE}\n" }
  s/^module\s+(\w+)/module $1_$ENV{SUFFIX}/;
' "$file"
