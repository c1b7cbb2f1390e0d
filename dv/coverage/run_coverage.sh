#!/usr/bin/env bash
# ============================================================================
# run_coverage.sh : run the test lists on coverage builds and report
# ============================================================================
set -u
build=${1:-build/cov}
jobs_max=${2:-3}
target=${COV_TARGET:-90}
out=$build/run
mkdir -p "$out/dat"
rm -f "$out"/*.log "$out"/*.result "$out"/dat/*.dat

# Jobs, read from the lists of make test. Regression lists (*_long.list)
# are not part of make test.
lists="dv/tb/tests.list dv/ref/tests.list $(ls dv/tests/*.list 2>/dev/null | grep -v '_long\.list$' | tr '\n' ' ')"
jobs=$(sed -e 's/#.*//' $lists | awk 'NF >= 3 {
  args = ""; name = $2
  for (i = 3; i <= NF; i++) if ($i ~ /^\+/) { args = args " " $i; name = name $i }
  for (i = 3; i <= NF; i++) if ($i !~ /^\+/) print $1, name, $i args }')

# COV_CONFIGS limits the runs to some builds, and the report names them
if [ -n "${COV_CONFIGS:-}" ]; then
  jobs=$(echo "$jobs" | awk -v keep=" $COV_CONFIGS " 'index(keep, " " $1 " ")')
fi
configs=$(echo "$jobs" | awk 'NF {print $1}' | sort -u | tr '\n' ' ')
echo "configurations: $configs"

run_one() {
  local out=$1 build=$2 cfg=$3 name=$4 seed=$5
  shift 5
  local test=${name%%+*}
  local log=$out/$cfg.$name.$seed.log
  timeout 900 "$build/tb/$cfg/Vjl2_tb_top" +TEST="$test" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/dat/$cfg.$name.$seed.dat" "$@" > "$log" 2>&1
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $test\$" "$log"; then
    echo "PASS" > "$out/$cfg.$name.$seed.result"
  else
    echo "FAIL" > "$out/$cfg.$name.$seed.result"
  fi
}
export -f run_one
echo "$jobs" | xargs -P "$jobs_max" -L 1 bash -c 'run_one "$@"' run_one "$out" "$build"

# Runs without a data file make the figures meaningless. A listed known
# failure that stops on an assertion writes no data, so it is named and
# left out of the figures instead.
known=dv/tests/known_failures.txt
is_known() {
  [ -f "$known" ] && sed -e 's/#.*//' "$known" | awk '{print $1}' |
    grep -qx -e "$2" -e "$1/$2" -e "$1/$2/$3"
}
runs=0
passed=0
missing=0
skipped=0
while read -r cfg name seed args; do
  [ -z "$cfg" ] && continue
  runs=$((runs + 1))
  result=$(cat "$out/$cfg.$name.$seed.result" 2>/dev/null)
  [ "$result" = PASS ] && passed=$((passed + 1))
  if [ ! -s "$out/dat/$cfg.$name.$seed.dat" ]; then
    if [ "$result" = FAIL ] && is_known "$cfg" "$name" "$seed"; then
      echo "no coverage data, known failure: $cfg $name seed $seed"
      skipped=$((skipped + 1))
    else
      echo "no coverage data: $cfg $name seed $seed ($out/$cfg.$name.$seed.log)"
      missing=$((missing + 1))
    fi
  fi
done <<< "$jobs"
echo "runs: $runs, passed: $passed, known failures without data: $skipped, other runs without data: $missing"
if [ "$runs" -eq 0 ] || [ "$missing" -gt 0 ]; then
  echo "coverage: FAILED, runs missing"
  exit 1
fi

# Merge, each build alone and then all builds from those
for cfg in $configs; do
  verilator_coverage --write "$build/merged.$cfg.dat" "$out"/dat/"$cfg".*.dat ||
    { echo "coverage: merge of $cfg FAILED"; exit 1; }
done
verilator_coverage --write "$build/merged.dat" $(for cfg in $configs; do echo "$build/merged.$cfg.dat"; done) ||
  { echo "coverage: merge FAILED"; exit 1; }
rm -rf "$build/annotate"
verilator_coverage --annotate "$build/annotate" --annotate-min 1 "$build/merged.dat" > /dev/null 2>&1

# Figures of each build alone, then of all builds against the target
for cfg in $configs; do
  echo "build $cfg"
  dv/coverage/report.py --dat "$build/merged.$cfg.dat" --detail "$build/report.$cfg.txt" || exit 1
done
echo "all builds"
exec dv/coverage/report.py --dat "$build/merged.dat" \
  --target "$target" --detail "$build/report.txt"
