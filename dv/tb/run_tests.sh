#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run every listed test and summarize
# ============================================================================
set -u
build=${1:-build}
shift $(( $# > 0 ? 1 : 0 ))
out=${TEST_OUT:-$build/test}
jobs_max=${TEST_JOBS:-$(nproc)}
mkdir -p "$out"
rm -f "$out"/*.log "$out"/*.result "$out"/*.time

# Test lists: the directed and system lists, then one list per topic. Lists
# named *_long.list hold regression seeds and run only when given by name.
if [ $# -gt 0 ]; then
  lists="$*"
else
  lists="dv/tb/tests.list dv/ref/tests.list $(ls dv/tests/*.list 2>/dev/null | grep -v '_long\.list$' | tr '\n' ' ')"
fi
# Jobs: config, test, seed and plusargs; a word starting with + on a list
# line is a plusarg of that line's runs, and the test is named with it
jobs=$(sed -e 's/#.*//' $lists | awk 'NF >= 3 {
  args = ""; name = $2
  for (i = 3; i <= NF; i++) if ($i ~ /^\+/) { args = args " " $i; name = name $i }
  for (i = 3; i <= NF; i++) if ($i !~ /^\+/) print $1, name, $i args }')

run_one() {
  local out=$1 build=$2 cfg=$3 name=$4 seed=$5
  shift 5
  local test=${name%%+*}
  local log=$out/$cfg.$name.$seed.log
  local TIMEFORMAT='%R %U %S'
  { time timeout "${TEST_TIMEOUT:-600}" "$build/tb/$cfg/Vjl2_tb_top" +TEST="$test" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" > "$log" 2>&1; } 2> "$out/$cfg.$name.$seed.time"
  local rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $test\$" "$log"; then
    echo "PASS" > "$out/$cfg.$name.$seed.result"
  else
    echo "FAIL" > "$out/$cfg.$name.$seed.result"
  fi
}
export -f run_one

# Run order
# The runs named in dv/tests/run_costs.txt start first, longest first, so
# that the parallel jobs finish together. The others follow in list order.
costs=dv/tests/run_costs.txt
order=$(echo "$jobs" | awk -v costs="$costs" '
  FILENAME == costs { sub(/#.*/, ""); if (NF >= 2) cost[$1] = $2; next }
  NF {
    weight = 0
    if (($1 "/" $2 "/" $3) in cost) weight = cost[$1 "/" $2 "/" $3]
    else if (($1 "/" $2) in cost) weight = cost[$1 "/" $2]
    printf "%s\t%d\t%s\n", weight, FNR, $0
  }' $([ -f "$costs" ] && echo "$costs") - | sort -t "$(printf '\t')" -k1,1gr -k2,2n | cut -f3-)
echo "$order" | xargs -P "$jobs_max" -L 1 bash -c 'run_one "$@"' run_one "$out" "$build"

# Summary, with the known failures that do not fail the target
known=dv/tests/known_failures.txt
pass=0
fail=0
known_fail=0
while read -r cfg test seed args; do
  [ -z "$cfg" ] && continue
  res=$(cat "$out/$cfg.$test.$seed.result" 2>/dev/null || echo FAIL)
  if [ "$res" = PASS ]; then
    pass=$((pass + 1))
    printf 'PASS   %-7s %-28s seed %s\n' "$cfg" "$test" "$seed"
  elif [ -f "$known" ] && sed -e 's/#.*//' "$known" | awk '{print $1}' |
    grep -qx -e "$test" -e "$cfg/$test" -e "$cfg/$test/$seed"; then
    known_fail=$((known_fail + 1))
    printf 'KNOWN  %-7s %-28s seed %s  (%s)\n' "$cfg" "$test" "$seed" "$out/$cfg.$test.$seed.log"
  else
    fail=$((fail + 1))
    printf 'FAIL   %-7s %-28s seed %s  (%s)\n' "$cfg" "$test" "$seed" "$out/$cfg.$test.$seed.log"
  fi
done <<< "$jobs"
[ $known_fail -gt 0 ] && echo "$known_fail of the failures are listed known issues"
echo "$pass passed, $((fail + known_fail)) failed"
[ $fail -eq 0 ]
