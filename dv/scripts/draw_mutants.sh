#!/usr/bin/env bash
# Draws mutant lines with shuf and appends them to the mutant table.
# Usage: draw_mutants.sh [-l LINES] TABLE SEED UNIT:COUNT:TEST:FILES,... ...
# LINES holds one file and line number a line, and limits the draw to those lines.
# Rows are deliberate test bugs, applied to a copy of the design only.
set -euo pipefail
only=
if [ "${1:-}" = -l ]; then only=$(realpath "$2"); shift 2; fi
table=$1; seed=$2; shift 2

control_ops=(
  's/^(\s*)if \((.*)\) begin$/\1if (!(\2)) begin/'
  's/ == / != /'
  's/ != / == /'
  's/ && / || /'
  's/ \|\| / \&\& /'
  "s/<= 1'b1;/<= 1'b0;/"
  "s/<= 1'b0;/<= 1'b1;/"
)
data_ops=(
  's/ \+ / - /'
  's/ - / + /'
  's/ \^ / \& /'
  's/ << / >> /'
  's/ >> / << /'
  's/ < / <= /'
  's/ > / >= /'
)

random_source() { openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 </dev/zero 2>/dev/null | head -c 65536; }

candidates() {
  local class=$1; shift
  local ops work
  if [ "$class" = control ]; then ops=("${control_ops[@]}"); else ops=("${data_ops[@]}"); fi
  work=$(mktemp -d)
  for file in "$@"; do
    grep -n -v -E '^\s*(//|localparam|parameter|input|output|wire|reg|integer|assert|`)' "$file" |
      grep -v -E '//|for \(|aresetn' | sed "s|^|$file\t|; s|:|\t|"
  done > "$work/all"
  if [ -n "$only" ]; then
    awk -F'\t' 'NR == FNR { split($0, field, /[ \t]+/); keep[field[1] FS field[2]]; next }
                 ($1 FS $2) in keep' "$only" "$work/all" > "$work/lines"
  else
    mv "$work/all" "$work/lines"
  fi
  : > "$work/out"
  for op in "${ops[@]}"; do
    cut -f3- "$work/lines" | sed -E "$op" > "$work/changed"
    paste "$work/lines" "$work/changed" | awk -F'\t' '$3 != $4' >> "$work/out"
    paste "$work/lines" "$work/changed" | awk -F'\t' '$3 == $4 { print $1 "\t" $2 "\t" $3 }' > "$work/rest"
    mv "$work/rest" "$work/lines"
  done
  cat "$work/out"
  rm -rf "$work"
}

if [ ! -f "$table" ]; then
  echo "# Deliberate test bugs: each row is applied to a copy of the design, never to the product." > "$table"
  printf 'id\tunit\tclass\tfile\tline\told\tnew\ttest\tci\treason\n' >> "$table"
fi
# Ids go on from the largest in the table, and a line that already has a row is not drawn again.
next=$(($(grep -o '^M[0-9]*' "$table" | tr -d M | sort -n | tail -n 1) + 1))
taken=$(awk -F'\t' '/^M/ { print $4 "\t" $5 }' "$table")
for spec in "$@"; do
  IFS=: read -r unit count test files <<< "$spec"
  IFS=, read -r -a file_list <<< "$files"
  for slot in $(seq 1 "$count"); do
    if [ $((next % 2)) = 1 ]; then class=control; else class=data; fi
    row=$(candidates "$class" "${file_list[@]}" |
          awk -F'\t' 'NR == FNR { seen[$1 FS $2]; next } !(($1 FS $2) in seen)' <(echo "$taken") - |
          shuf -n 1 --random-source=<(random_source "$seed$unit$slot"))
    [ -n "$row" ] || { echo "no $class line in $unit" >&2; exit 1; }
    IFS=$'\t' read -r file number old new <<< "$row"
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\tno\t\n' "$next" "$unit" "$class" "$file" "$number" "$old" "$new" "$test" >> "$table"
    taken=$(printf '%s\n%s\t%s' "$taken" "$file" "$number")
    next=$((next + 1))
  done
done
