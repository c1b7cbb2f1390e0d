#!/usr/bin/env bash
# ============================================================================
# apply.sh : write one mutant into a copy of a source file
# ============================================================================
# Usage: apply.sh SOURCE LINE OLD NEW COPY
# The mutant goes on the recorded line, or on the nearest line that still
# holds the old text after later edits, and that line number is printed. Exit 2 when no line holds the old
# text, 3 when the copy comes out equal to the source.
set -u
source_file=$1
line=$2
old=$3
new=$4
copy=$5

target=$(grep -nF -- "$old" "$source_file" 2>/dev/null | cut -d: -f1 |
  awk -v l="$line" '{d = $1 - l; if (d < 0) d = -d; print d, $1}' | sort -n | head -1 | cut -d' ' -f2)
[ -z "$target" ] && exit 2

OLD=$old NEW=$new awk -v t="$target" 'NR == t {
    i = index($0, ENVIRON["OLD"])
    $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"])) }
  { print }' "$source_file" > "$copy.new" && mv "$copy.new" "$copy"
echo "$target"
cmp -s "$source_file" "$copy" && exit 3
exit 0
