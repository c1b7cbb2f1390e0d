#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the home's listed tests and summarize
# ============================================================================
set -u
builds=$1
shift
out=$builds/runs
jobs_max=${TEST_JOBS:-2}
mkdir -p "$out"
rm -f "$out"/*.log "$out"/*.result

# List lines: config, test, seeds, and plusargs starting with +
jobs=$(sed -e 's/#.*//' "$@" | awk 'NF >= 3 {
  args = ""
  for (i = 3; i <= NF; i++) if ($i ~ /^\+/) args = args " " $i
  for (i = 3; i <= NF; i++) if ($i !~ /^\+/) print $1, $2, $i args }')

run_one() {
  local out=$1 builds=$2 cfg=$3 test=$4 seed=$5
  shift 5
  local log=$out/$cfg.$test.$seed.log
  # Extra plusargs for every run, for example a raised error limit to see
  # past a known checker failure
  set -- "$@" ${HN_TB_ARGS:-}
  timeout "${TEST_TIMEOUT:-300}" "$builds/$cfg/Vjl2_hn_tb_top" +TEST="$test" +SEED="$seed" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 "$@" > "$log" 2>&1
  local rc=$?

  # A bound checker's assertion fails the run, except the error assertions
  # (a_err_*) where the list raises the error limit for errors made on
  # purpose. Every error fires one, so an error test must see at least one.
  local fired others bad=0
  fired=$(grep -c "Assertion failed" "$log")
  others=$(grep "Assertion failed" "$log" | grep -vc "\.a_err_[a-z_]*:")
  case " $* " in
    *" +verilator+error+limit+"*) [ "$others" -gt 0 ] && bad=1 ;;
    *) [ "$fired" -gt 0 ] && bad=1 ;;
  esac
  case $test in
    err_*) [ "$fired" -eq 0 ] && bad=1 ;;
  esac
  if [ $rc -eq 0 ] && [ $bad -eq 0 ] && grep -q "^PASS $test\$" "$log"; then
    echo PASS > "$out/$cfg.$test.$seed.result"
  else
    echo FAIL > "$out/$cfg.$test.$seed.result"
  fi
}
export -f run_one
echo "$jobs" | grep . | xargs -P "$jobs_max" -L 1 bash -c 'run_one "$@"' run_one "$out" "$builds"

# A listed known failure keeps its run from failing the target
known=dv/hn/tests/known_failures.txt
pass=0
fail=0
known_fail=0
while read -r cfg test seed args; do
  [ -z "$cfg" ] && continue
  res=$(cat "$out/$cfg.$test.$seed.result" 2>/dev/null || echo FAIL)
  if [ "$res" = PASS ]; then
    pass=$((pass + 1))
    printf 'PASS   %-8s %-24s seed %s\n' "$cfg" "$test" "$seed"
  elif [ -f "$known" ] && sed -e 's/#.*//' "$known" | awk '{print $1}' |
    grep -qx -e "$test" -e "$cfg/$test" -e "$cfg/$test/$seed"; then
    known_fail=$((known_fail + 1))
    printf 'KNOWN  %-8s %-24s seed %s  (%s)\n' "$cfg" "$test" "$seed" "$out/$cfg.$test.$seed.log"
  else
    fail=$((fail + 1))
    printf 'FAIL   %-8s %-24s seed %s  (%s)\n' "$cfg" "$test" "$seed" "$out/$cfg.$test.$seed.log"
  fi
done <<< "$jobs"
[ $known_fail -gt 0 ] && echo "$known_fail of the failures are listed known issues"
echo "$pass passed, $((fail + known_fail)) failed"
[ $fail -eq 0 ]
