#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# These mutants are deliberate test bugs. Each one is applied to a copy of
# the tree under build/mutants, never to the sources. The test column names
# a test of the one-cache build, or config/test. Usage: run.sh [id ...]
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
out=build/mutants
mkdir -p "$out"
ids=("$@")
[ ${#ids[@]} -eq 0 ] && mapfile -t ids < <(awk -F'\t' 'NR > 1 {print $1}' "$table")

killed=0
survived=0
broken=0
for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ where _ test old new _ <<< "$row"
  config=one
  if [[ $test == */* ]]; then
    config=${test%%/*}
    test=${test#*/}
  fi
  file=${where%%:*}
  line=${where##*:}
  work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  cp -r rtl dv Makefile "$work"/

  # The mutant goes on the recorded line, or on the nearest line that still
  # holds the old text after later edits
  target=$(grep -nF -- "$old" "$work/$file" | cut -d: -f1 |
    awk -v l="$line" '{d = $1 - l; if (d < 0) d = -d; print d, $1}' | sort -n | head -1 | cut -d' ' -f2)
  if [ -z "$target" ]; then
    echo "mutant $id: line gone"
    broken=$((broken + 1))
    continue
  fi
  OLD=$old NEW=$new awk -v t="$target" 'NR == t {
      i = index($0, ENVIRON["OLD"])
      $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"])) }
    { print }' "$work/$file" > "$work/$file.new" && mv "$work/$file.new" "$work/$file"

  if ! make -C "$work" --no-print-directory BUILD=build build/tb/$config/Vjl2_tb_top > "$work/build.log" 2>&1; then
    echo "mutant $id: does not build"
    broken=$((broken + 1))
    continue
  fi
  log=$work/run.log
  timeout 300 "$work/build/tb/$config/Vjl2_tb_top" +TEST="$test" +SEED=1 +verilator+seed+1 \
    +verilator+rand+reset+2 > "$log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "mutant $id: wall-clock time-out, not a kill"
    survived=$((survived + 1))
  elif grep -q "^PASS $test\$" "$log"; then
    echo "mutant $id: survived ($test)"
    survived=$((survived + 1))
  else
    echo "mutant $id: killed by $test"
    killed=$((killed + 1))
  fi
done
echo "$killed killed, $survived survived, $broken not run"
[ $survived -eq 0 ] && [ $broken -eq 0 ]
