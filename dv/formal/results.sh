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
declare -A assertion=(
  [own]=a_single_owner
  [dirty]=a_dirty_once
  [queued]=a_queued_silent
  [retire]=a_retire_bound
)

status_of() {
  if [ -f "$1/status" ]; then
    awk 'NR == 1 {print $1}' "$1/status"
  elif [ -d "$1" ]; then
    echo STOPPED
  else
    echo MISSING
  fi
}

option_of() {
  awk -v key="$2" '$1 == key {print $2}' "$1/config.sby" 2> /dev/null | tail -n 1
}

seconds_of() {
  grep -o "Elapsed clock time.*(\([0-9]*\))" "$1/logfile.txt" 2> /dev/null |
    sed 's/.*(\([0-9]*\))/\1/' | head -n 1
}

# Steps the base case checked without a failure
base_depth() {
  local log=$1/logfile.txt
  [ -f "$log" ] || { echo 0; return; }
  if grep -q "returned pass for basecase\|returned pass$" "$log"; then
    option_of "$1" depth
  else
    # Step n is checked once the solver has moved on to step n + 1
    grep -o "engine_0[.a-z]*: .*Checking assumptions in step [0-9]*" "$log" |
      awk '{n = $NF} END {print (n == "" ? 0 : n)}'
  fi
}

# Frames abc bmc3 finished, counted from frame 0, or all of them on a pass
bmc3_depth() {
  local log=$1/logfile.txt
  [ -f "$log" ] || { echo 0; return; }
  if grep -q "No output asserted in [0-9]* frames" "$log"; then
    grep -o "No output asserted in [0-9]* frames" "$log" | awk '{print $5}' | tail -n 1
  else
    grep -o "engine_0: *[0-9]* + :" "$log" | awk '{n = $2 + 1} END {print n + 0}'
  fi
}

# Either engine of the BMC jobs
bmc_depth() {
  if grep -q "abc bmc3" "$1/config.sby" 2> /dev/null; then bmc3_depth "$1"; else base_depth "$1"; fi
}

# Deepest frame pdr closed
pdr_frame() {
  grep -o "engine_0: *[0-9]* :" "$1/logfile.txt" 2> /dev/null |
    awk '{n = $2} END {print (n == "" ? 0 : n)}'
}

trace_of() {
  grep -o "counterexample trace[^:]*: .*" "$1/logfile.txt" 2> /dev/null | head -n 1 | sed 's/.*: //'
}

failed_assertion() {
  grep -o "failed assertion [^ ]*" "$1/logfile.txt" 2> /dev/null | head -n 1 | sed 's/failed assertion //'
}

# The BMC job that failed on the assertion of a property, if any
failed_bmc() {
  local bmc
  for bmc in base_bmc open_bmc all_bmc; do
    [ "$(status_of "$build/$bmc")" = FAIL ] || continue
    failed_assertion "$build/$bmc" | grep -q "${assertion[$1]}" && { echo $bmc; return; }
  done
}

# How a job ended, in words
ending_of() {
  case $1 in
    PASS)    echo "full depth" ;;
    TIMEOUT) echo "time-out" ;;
    STOPPED) echo "stopped" ;;
    *)       echo "$1" ;;
  esac
}

# Deepest bound without a failure over the given BMC jobs, or the failure
check_line() {
  local name=$1 job s d depth=-1 best=""
  shift
  for job in "$@"; do
    s=$(status_of "$build/$job")
    [ "$s" = PASS ] || unproved=1
    [ "$s" = MISSING ] && continue
    if [ "$s" = FAIL ]; then
      printf "%-30s %s\n" "$name" "failed: $(failed_assertion "$build/$job") ($job), trace $(trace_of "$build/$job")"
      return
    fi
    d=$(bmc_depth "$build/$job")
    [ "$d" -gt "$depth" ] && { depth=$d; best="$job, $(ending_of "$s")"; }
  done
  if [ -z "$best" ]; then
    printf "%-30s %s\n" "$name" "not run"
  else
    printf "%-30s %s\n" "$name" "bounded at depth $depth from reset ($best)"
  fi
}

# The first BMC job of every assertion that covers the base case to the given depth
base_case() {
  local bmc
  for bmc in base_bmc all_bmc; do
    [ -d "$build/$bmc" ] || continue
    [ "$(status_of "$build/$bmc")" = FAIL ] && continue
    [ "$(bmc_depth "$build/$bmc")" -ge "$1" ] && { echo $bmc; return; }
  done
}

unproved=0
printf "%-30s %s\n" "Property" "Result"
for p in $properties; do
  ind=$build/${p}_ind
  pdr=$build/${p}_pdr
  # The shared pdr job decides own, dirty and retire each on its own
  [ -d "$pdr" ] || [ "$p" = queued ] || pdr=$build/open_pdr
  s_ind=$(status_of "$ind")
  s_pdr=$(status_of "$pdr")
  base_fail=0
  grep -q "returned FAIL for basecase\|returned FAIL$" "$ind/logfile.txt" 2> /dev/null && base_fail=1
  step=$build/${p}_step
  step_pass=0
  grep -q "returned pass for induction" "$step/logfile.txt" 2> /dev/null && step_pass=1
  if [ "$s_ind" = PASS ]; then
    result="proved (k-induction, depth $(option_of "$ind" depth), $(seconds_of "$ind") s)"
  elif [ $step_pass -eq 1 ] && base=$(base_case "$(option_of "$step" depth)") && [ -n "$base" ]; then
    # Induction step alone, base case from a BMC of every assertion
    result="proved (k-induction, depth $(option_of "$step" depth), step $(seconds_of "$step") s, base case in $base)"
  elif [ "$s_pdr" = PASS ]; then
    result="proved (abc pdr, $(seconds_of "$pdr") s)"
  elif [ "$s_ind" = FAIL ] && [ $base_fail -eq 1 ]; then
    result="failed: $(failed_assertion "$ind") (k-induction base case), trace $(trace_of "$ind")"
    unproved=1
  elif [ "$s_pdr" = FAIL ]; then
    result="failed: $(failed_assertion "$pdr") (abc pdr), trace $(trace_of "$pdr")"
    unproved=1
  elif bmc_fail=$(failed_bmc "$p") && [ -n "$bmc_fail" ]; then
    result="failed: $(failed_assertion "$build/$bmc_fail") (BMC from reset, $bmc_fail), trace $(trace_of "$build/$bmc_fail")"
    unproved=1
  elif [ ! -d "$ind" ] && [ ! -d "$pdr" ] && [ ! -d "$step" ] && [ ! -d "$build/base_bmc" ] &&
    [ ! -d "$build/open_bmc" ] && [ ! -d "$build/all_bmc" ]; then
    result="not run"
    unproved=1
  else
    # The deepest of the induction's base case and the BMC jobs from reset
    depth=$(base_depth "$ind")
    from="${p}_ind"
    for bmc in base_bmc open_bmc all_bmc; do
      [ "$bmc" = open_bmc ] && [ "$p" = queued ] && continue
      s_bmc=$(status_of "$build/$bmc")
      [ "$s_bmc" = MISSING ] || [ "$s_bmc" = FAIL ] && continue
      d_bmc=$(bmc_depth "$build/$bmc")
      [ "$d_bmc" -gt "$depth" ] && { depth=$d_bmc; from="$bmc, $(ending_of "$s_bmc")"; }
    done
    why=$(failed_assertion "$ind")
    engine="induction $s_ind"
    [ "$s_ind" = MISSING ] && engine="induction not run"
    if [ ! -d "$ind" ] && [ -d "$step" ]; then
      why=$(failed_assertion "$step")
      engine="induction step $([ -n "$why" ] && echo FAIL || status_of "$step")"
    fi
    [ "$s_pdr" = MISSING ] && s_pdr="not run"
    result="not proved, bounded at depth $depth from reset ($from), $engine${why:+ at $why}, pdr $s_pdr"
    unproved=1
  fi
  printf "%-30s %s\n" "${title[$p]}" "$result"
done

# Every assertion and invariant together, base case only
check_line "harness invariants" base_bmc all_bmc

# Harness checks: every cover reached, no home rule broken
reach=$build/reach
s=$(status_of "$reach")
[ "$s" = PASS ] || unproved=1
covers=$(grep -o "c_[a-z_]* *: *cover" "$(dirname "$0")/jl2_fv_top.sv" | awk '{print $1}')
reached=$(grep -o "Reached cover statement in step [0-9]* at jl2_fv_top: [a-z_]*" \
  "$reach/logfile.txt" 2> /dev/null | awk '{print $NF, $6}')
missed=$(for c in $covers; do echo "$reached" | grep -q "^$c " || echo $c; done)
# Steps searched before the run ended
searched=$(grep -o "Checking cover reachability in step [0-9]*" "$reach/logfile.txt" 2> /dev/null |
  awk '{n = $NF} END {print (n == "" ? 0 : n)}')
if [ "$s" = MISSING ]; then
  cover_line="not run"
elif [ "$s" = PASS ]; then
  cover_line="all $(echo $covers | wc -w) reached"
else
  cover_line="$(echo "$reached" | grep -c .) of $(echo $covers | wc -w) reached in $searched steps (reach, $(ending_of "$s")), not reached: $(echo $missed | sed 's/ /, /g')"
fi
printf "%-30s %s\n" "harness covers" "$cover_line"
[ -n "$reached" ] && echo "$reached" | awk '{printf "%-30s %s (step %s)\n", "", $1, $2}'
check_line "harness home rules" home_bmc all_bmc

if [ $unproved -ne 0 ]; then
  echo "formal: not every property is proved"
  exit 1
fi
echo "formal: every property proved"
