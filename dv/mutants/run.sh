#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# These mutants are deliberate test bugs. Each one is applied to a copy of
# the tree under build/mutants, never to the sources. The test column names
# a test of the one-cache build, or config/test. Usage: run.sh [id ...]
#
# The run fails when a row recorded as killed survives, when a mutant can
# not be applied or built, or when a row has no recorded result. Rows
# recorded as survived are reported and do not fail the run, because each
# stands in the known-issues list of the README. Rows recorded as gone lost
# their line in a later change of the design, and rows recorded as
# equivalent are proved by make eqy, so neither is run.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
out=build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
mkdir -p "$out"
ids=("$@")
# Rows whose line is gone from the design stay in the table as history
[ ${#ids[@]} -eq 0 ] && mapfile -t ids < <(awk -F'\t' 'NR > 1 && $7 != "gone" && $7 != "equivalent" {print $1}' "$table")

# Mutant copies are built without C++ optimization, which halves the build
# time and costs a few seconds of simulation.
run_one() {
  local table=$1 out=$2 id=$3
  local row where test old new config file line work target log rc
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
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$work"

  # The mutant goes on the recorded line, or on the nearest line that still
  # holds the old text after later edits
  target=$(grep -nF -- "$old" "$work/$file" 2>/dev/null | cut -d: -f1 |
    awk -v l="$line" '{d = $1 - l; if (d < 0) d = -d; print d, $1}' | sort -n | head -1 | cut -d' ' -f2)
  if [ -z "$target" ]; then
    echo "gone" > "$work/result"
    return
  fi
  OLD=$old NEW=$new awk -v t="$target" 'NR == t {
      i = index($0, ENVIRON["OLD"])
      $0 = substr($0, 1, i - 1) ENVIRON["NEW"] substr($0, i + length(ENVIRON["OLD"])) }
    { print }' "$work/$file" > "$work/$file.new" && mv "$work/$file.new" "$work/$file"
  if cmp -s "$file" "$work/$file"; then
    echo "unchanged" > "$work/result"
    return
  fi

  if ! make -C "$work" --no-print-directory BUILD=build BUILD_JOBS=1 \
    OPT_MAKEFLAGS="OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    build/tb/$config/Vjl2_tb_top > "$work/build.log" 2>&1; then
    echo "nobuild" > "$work/result"
    return
  fi
  log=$work/run.log
  timeout 600 "$work/build/tb/$config/Vjl2_tb_top" +TEST="$test" +SEED=1 +verilator+seed+1 \
    +verilator+rand+reset+2 > "$log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "timeout" > "$work/result"
  elif grep -q "^PASS $test\$" "$log"; then
    echo "survived" > "$work/result"
  else
    echo "killed" > "$work/result"
  fi
  rm -rf "$work/build/tb/$config/obj"
}
export -f run_one
printf '%s\n' "${ids[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' run_one "$table" "$out" {}

# Summary against the recorded results
killed=0
survived=0
bad=0
for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ where _ test _ _ recorded <<< "$row"
  seen=$(cat "$out/$id/result" 2>/dev/null || echo "missing")
  case $seen in
    killed)
      killed=$((killed + 1))
      if [ "$recorded" = killed ]; then
        echo "mutant $id: killed by $test"
      else
        bad=$((bad + 1))
        echo "mutant $id: killed by $test, recorded as $recorded"
      fi
      ;;
    survived)
      survived=$((survived + 1))
      if [ "$recorded" = survived ]; then
        echo "mutant $id: survived $test, a listed survivor"
      else
        bad=$((bad + 1))
        echo "mutant $id: survived $test, recorded as $recorded"
      fi
      ;;
    *)
      bad=$((bad + 1))
      echo "mutant $id: $seen ($where, $test), not run"
      ;;
  esac
done
echo "$killed killed, $survived survived, $bad not as recorded"
[ $bad -eq 0 ]
