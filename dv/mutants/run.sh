#!/usr/bin/env bash
# ============================================================================
# run.sh : apply each mutant to a copy and run its test
# ============================================================================
# These mutants are deliberate test bugs. Each one is applied to a copy of
# the tree under build/mutants, never to the sources. The test column names
# a test of the one-cache build, config/test, or config/test/seed, and the
# test may carry plusargs as in the test lists (snoop_bound+UPGRADE_STORM).
# Without a seed the run uses seed 1. Usage: run.sh [id ...]
#
# The run fails when a row recorded as killed survives, when a mutant can
# not be applied or built, when its run hits the time limit, or when a row
# has no recorded result. Rows recorded as survived are reported and do not
# fail the run, because each stands in the known-issues list of the README.
# Rows recorded as lost had their line removed by a later change of the
# design, and rows recorded as equivalent are proved by make eqy, make miter
# or make formal-book, so neither is run. Lines starting with # are comments.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
out=build/mutants
jobs=${MUTANT_JOBS:-$(nproc)}
cpu_margin=${MUTANT_CPU_MARGIN:-3}
cpu_min=${MUTANT_CPU_MIN:-60}
wall_factor=${MUTANT_WALL_FACTOR:-10}
mkdir -p "$out"
ids=("$@")
# Rows that lost their line stay in the table as history
[ ${#ids[@]} -eq 0 ] && mapfile -t ids < <(awk -F'\t' '$1 ~ /^[0-9]+$/ && $7 != "lost" && $7 != "equivalent" {print $1}' "$table")

# Every copy compiles through the compiler cache of this tree, and each
# mutant build is a make of its own
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
unset MAKEFLAGS MFLAGS MAKELEVEL

# Build, test and seed of each row. The test keeps its plusargs in its
# name, as in the result files of dv/tb/run_tests.sh.
declare -A config_of test_of seed_of
for id in "${ids[@]}"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ _ _ test _ _ _ <<< "$row"
  IFS=/ read -r -a parts <<< "$test"
  case ${#parts[@]} in
    1) config_of[$id]=one test_of[$id]=${parts[0]} seed_of[$id]=1 ;;
    2) config_of[$id]=${parts[0]} test_of[$id]=${parts[1]} seed_of[$id]=1 ;;
    *) config_of[$id]=${parts[0]} test_of[$id]=${parts[1]} seed_of[$id]=${parts[2]} ;;
  esac
done

# ============================================================================
# Unmutated builds and reference runs
# ============================================================================
# The unmutated builds fill the compiler cache that the copies draw on. After
# make test they are up to date and cost nothing.
configs=$(printf '%s\n' "${config_of[@]}" | sort -u)
if ! make --no-print-directory -j"$jobs" $(printf 'build/tb/%s/Vjl2_tb_top ' $configs); then
  echo "mutants: the unmutated testbench does not build"
  exit 1
fi

# Each test runs once on the unmutated build with the row's seed, for the
# processor time of one cycle and the cycle watchdog of the test. A run of
# make test newer than the build is taken as it is.
ref=$out/ref
rm -rf "$ref"
mkdir -p "$ref"
: > "$ref/missing.list"
for run in $(for id in "${ids[@]}"; do echo "${config_of[$id]}/${test_of[$id]}/${seed_of[$id]}"; done | sort -u); do
  IFS=/ read -r config test seed <<< "$run"
  done_run=build/test/$config.$test.$seed
  if [ -f "$done_run.result" ] && [ -f "$done_run.time" ] &&
    [ "$done_run.result" -nt "build/tb/$config/Vjl2_tb_top" ]; then
    cp "$done_run.result" "$done_run.time" "$done_run.log" "$ref/"
  else
    # A list line gives the plusargs as words of their own
    echo "$config ${test%%+*} $seed $(echo "${test#"${test%%+*}"}" | sed 's/+/ +/g')" >> "$ref/missing.list"
  fi
done
if [ -s "$ref/missing.list" ]; then
  mkdir -p "$ref/run"
  TEST_OUT=$ref/run TEST_JOBS=$jobs dv/tb/run_tests.sh build "$ref/missing.list" > "$ref/run.log"
  cp "$ref"/run/*.result "$ref"/run/*.time "$ref"/run/*.log "$ref/" 2>/dev/null
fi

# ============================================================================
# Mutant runs
# ============================================================================
# A mutant run ends at the latest when the cycle watchdog of its test fires.
# Its limit is processor time, so a loaded machine does not stop it early,
# and is set to the time the unmutated build takes to simulate up to the
# watchdog, times a margin. The wall-clock limit is a backstop far above it.
run_one() {
  local table=$1 out=$2 id=$3 config=$4 test=$5 seed=$6 cpu_limit=$7 wall_limit=$8
  local row where old new file line work log rc name plusargs
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  IFS=$'\t' read -r _ where _ _ old new _ <<< "$row"
  file=${where%%:*}
  line=${where##*:}
  work=$out/$id
  rm -rf "$work"
  mkdir -p "$work"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$work"

  dv/mutants/apply.sh "$file" "$line" "$old" "$new" "$work/$file" > /dev/null
  case $? in
    0) ;;
    2)
      echo "lost" > "$work/result"
      return
      ;;
    *)
      echo "unchanged" > "$work/result"
      return
      ;;
  esac

  local start=$SECONDS
  if ! make -C "$work" --no-print-directory BUILD=build BUILD_JOBS=1 \
    build/tb/$config/Vjl2_tb_top > "$work/build.log" 2>&1; then
    echo "nobuild" > "$work/result"
    return
  fi
  echo "build $((SECONDS - start)) s" > "$work/build.time"
  log=$work/run.log
  name=${test%%+*}
  read -r -a plusargs <<< "$(echo "${test#"$name"}" | sed 's/+/ +/g')"
  local TIMEFORMAT='%R %U %S'
  { time { (ulimit -S -t "$cpu_limit"
    exec timeout "$wall_limit" "$work/build/tb/$config/Vjl2_tb_top" +TEST="$name" +SEED="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 "${plusargs[@]}") > "$log" 2>&1; }; } 2> "$work/time"
  rc=$?
  echo "limit $cpu_limit s of processor time, $wall_limit s wall clock" >> "$work/time"
  if [ $rc -eq 124 ]; then
    echo "timeout" > "$work/result"
  elif [ $rc -eq 152 ]; then
    echo "cpu-limit" > "$work/result"
  elif grep -q "^PASS $name\$" "$log"; then
    echo "survived" > "$work/result"
  else
    echo "killed" > "$work/result"
  fi
  rm -rf "$work/build/tb/$config/obj"
}
export -f run_one

# Longest runs first, so the slowest rows do not trail at the end
: > "$out/jobs"
for id in "${ids[@]}"; do
  config=${config_of[$id]}
  test=${test_of[$id]}
  seed=${seed_of[$id]}
  rm -rf "${out:?}/$id"
  result=$(cat "$ref/$config.$test.$seed.result" 2>/dev/null || echo missing)
  if [ "$result" != PASS ]; then
    mkdir -p "$out/$id"
    if [ "$result" = FAIL ]; then
      echo "test fails unmutated" > "$out/$id/result"
    else
      echo "no unmutated run" > "$out/$id/result"
    fi
    continue
  fi
  times=$(awk -v margin="$cpu_margin" -v floor="$cpu_min" '
    NR == FNR { if (/^[0-9.]+ [0-9.]+ [0-9.]+$/) cpu = $2 + $3; next }
    /^cycles [0-9]+, watchdog [0-9]+$/ { cycles = $2 + 0; watchdog = $4 + 0 }
    END {
      if (cycles == 0 || watchdog == 0) exit 1
      limit = margin * cpu * (watchdog > cycles ? watchdog : cycles) / cycles
      printf "%d %d", cpu + 1, (limit > floor ? limit : floor) + 1 }' \
    "$ref/$config.$test.$seed.time" "$ref/$config.$test.$seed.log") || {
    mkdir -p "$out/$id"
    echo "no cycle count in the unmutated run" > "$out/$id/result"
    continue
  }
  read -r cpu limit <<< "$times"
  echo "$cpu $id $config $test $seed $limit $((limit * wall_factor))" >> "$out/jobs"
done
sort -k1,1nr "$out/jobs" | cut -d' ' -f2- |
  xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one "$table" "$out"

# ============================================================================
# Summary against the recorded results
# ============================================================================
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
      echo "mutant $id: $seen ($where, $test), no result"
      ;;
  esac
done
# Rows not run, on a run of the whole table
[ $# -eq 0 ] && awk -F'\t' '$1 ~ /^[0-9]+$/ && ($7 == "lost" || $7 == "equivalent") {print "mutant " $1 ": recorded as " $7 ", not run"}' "$table"
echo "$killed killed, $survived survived, $bad not as recorded"
[ $bad -eq 0 ]
