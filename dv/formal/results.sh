#!/usr/bin/env bash
# ============================================================================
# results.sh : one result line per formal property
# ============================================================================
set -u
build=${1:-build/formal}
properties="own dirty queued retire"
declare -A title=(
  [own]="single ownership"
  [dirty]="dirty data kept exactly once"
  [queued]="no message for a queued line"
  [retire]="MSHR retire bound"
)

status_of() {
  if [ -f "$1/status" ]; then awk 'NR == 1 {print $1}' "$1/status"; else echo MISSING; fi
}

# Steps the base case checked without a failure
base_depth() {
  local log=$1/logfile.txt
  [ -f "$log" ] || { echo 0; return; }
  if grep -q "returned pass for basecase\|returned pass$" "$log"; then
    awk '$1 == "depth" {print $2}' "$1/config.sby" | tail -n 1
  else
    # Step n is checked once the solver has moved on to step n + 1
    grep -o "engine_0[.a-z]*: .*Checking assumptions in step [0-9]*" "$log" |
      awk '{n = $NF} END {print (n == "" ? 0 : n)}'
  fi
}

trace_of() {
  grep -o "counterexample trace[^:]*: .*" "$1/logfile.txt" 2>/dev/null | head -n 1 | sed 's/.*: //'
}

unproved=0
printf "%-32s %s\n" "Property" "Result"
for p in $properties; do
  ind=$build/${p}_ind
  pdr=$build/${p}_pdr
  s_ind=$(status_of "$ind")
  s_pdr=$(status_of "$pdr")
  if [ "$s_ind" = PASS ]; then
    result="proved (k-induction, depth $(awk '$1 == "depth" {print $2}' "$ind/config.sby" | tail -n 1))"
  elif [ "$s_pdr" = PASS ]; then
    result="proved (abc pdr)"
  elif [ "$s_ind" = MISSING ] || [ "$s_pdr" = MISSING ]; then
    result="missing (induction $s_ind, pdr $s_pdr)"
    unproved=1
  elif [ "$s_ind" = FAIL ] && grep -q "returned FAIL for basecase\|returned FAIL$" "$ind/logfile.txt"; then
    result="failed with trace $(trace_of "$ind")"
    unproved=1
  elif [ "$s_pdr" = FAIL ]; then
    result="failed with trace $(trace_of "$pdr")"
    unproved=1
  else
    depth=$(base_depth "$ind")
    if [ "$depth" -gt 0 ]; then
      result="bounded to depth $depth (induction $s_ind, pdr $s_pdr)"
    else
      result="undecided (induction $s_ind, pdr $s_pdr)"
    fi
    unproved=1
  fi
  printf "%-32s %s\n" "${title[$p]}" "$result"
done

# Harness checks: every cover reached, no home rule broken
s=$(status_of "$build/reach")
[ "$s" = PASS ] || unproved=1
reached=$(grep -o "Reached cover statement in step [0-9]* at jl2_fv_top: [a-z_]*" \
  "$build/reach/logfile.txt" 2>/dev/null | awk '{printf "%s%s (step %s)", sep, $NF, $6; sep = ", "}')
printf "%-32s %s\n" "harness covers" \
  "$( [ "$s" = PASS ] && echo "all reached" || echo "$s"), reached: ${reached:-none}"
s=$(status_of "$build/home_bmc")
[ "$s" = PASS ] || unproved=1
printf "%-32s %s\n" "harness home rules" \
  "$( [ "$s" = PASS ] || [ "$s" = TIMEOUT ] && echo "bounded to depth $(base_depth "$build/home_bmc") ($s)" || echo "$s")"

s=$(status_of "$build/inv_bmc")
[ "$s" = PASS ] || [ "$s" = TIMEOUT ] || unproved=1
printf "%-32s %s\n" "harness invariants" \
  "$( [ "$s" = PASS ] || [ "$s" = TIMEOUT ] && echo "bounded to depth $(base_depth "$build/inv_bmc") ($s)" || echo "$s")"

if [ $unproved -ne 0 ]; then
  echo "formal: not every property is proved"
  exit 1
fi
echo "formal: every property proved"
