#!/usr/bin/env bash
# ============================================================================
# run.sh : run the mutant table on one selectable copy of the RTL
# ============================================================================
# The rows are deliberate test bugs. dv/mutants/mux.py writes all of them
# into one copy of rtl/ under build/mutants, each behind its own value of
# jl2_mutant_pkg::select, which a run takes from +MUTANT=<id> (0 without).
# The sources are never changed. Usage: run.sh [id ...], where the ids
# choose the rows to run and the copy always holds every row.
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
out=build/mutants
copy=$out/copy
jobs=${MUTANT_JOBS:-$(nproc)}
cpu_margin=${MUTANT_CPU_MARGIN:-3}
cpu_min=${MUTANT_CPU_MIN:-60}
wall_factor=${MUTANT_WALL_FACTOR:-10}
mkdir -p "$out"

# The copy's testbenches compile through the compiler cache of make test
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
unset MAKEFLAGS MFLAGS MAKELEVEL

# ============================================================================
# Copy with selects
# ============================================================================
mux_status=0
python3 dv/mutants/mux.py "$table" "$copy" > "$out/mux.log" || mux_status=1
if [ ! -s "$copy/rows.tsv" ]; then
  cat "$out/mux.log"
  echo "mutants: the copy was not written"
  exit 1
fi

# The file list changes only with the copy, so an unchanged copy is not
# built again
{
  echo dv/mutants/jl2_mutant_pkg.sv
  sed "s|rtl/|$copy/rtl/|" rtl/jl2_sim.f
} > "$out/jl2_sim.f.new"
stamp=$(cat "$out/jl2_sim.f.new" dv/mutants/jl2_mutant_pkg.sv $(find "$copy/rtl" -type f | sort) | md5sum)
if [ "$stamp" != "$(cat "$out/copy.md5" 2>/dev/null)" ] || [ ! -f "$out/jl2_sim.f" ]; then
  mv "$out/jl2_sim.f.new" "$out/jl2_sim.f"
  echo "$stamp" > "$out/copy.md5"
else
  rm -f "$out/jl2_sim.f.new"
fi

# Verilator -Wall and slang on the builds of make lint. A select that
# breaks a constant expression or a width fails here.
lint_builds=${MUTANT_LINT_BUILDS:-default small large layout formal}
if ! make --no-print-directory -j"$jobs" --output-sync=target SIM_F="$out/jl2_sim.f" \
  $(printf 'lint-%s ' $lint_builds) > "$out/lint.log" 2>&1; then
  cat "$out/lint.log"
  echo "mutants: the copy fails lint"
  exit 1
fi

# ============================================================================
# Rows to run
# ============================================================================
# The test column is test, config/test or config/test/seed, and the test
# may carry plusargs (snoop_bound+UPGRADE_STORM). Seed 1 by default.
declare -A run_of state_of where_of form_of recorded_of test_of
ids=()
while IFS=$'\t' read -r id state where form; do
  [ $# -eq 0 ] || printf '%s\n' "$@" | grep -qx "$id" || continue
  ids+=("$id")
  state_of[$id]=$state
  where_of[$id]=$where
  form_of[$id]=$form
done < "$copy/rows.tsv"
while IFS=$'\t' read -r id _ _ test _ _ recorded; do
  [ -n "${state_of[$id]+set}" ] || continue
  recorded_of[$id]=$recorded
  test_of[$id]=$test
  IFS=/ read -r -a parts <<< "$test"
  case ${#parts[@]} in
    1) run_of[$id]=one/${parts[0]}/1 ;;
    2) run_of[$id]=${parts[0]}/${parts[1]}/1 ;;
    *) run_of[$id]=${parts[0]}/${parts[1]}/${parts[2]} ;;
  esac
done < <(grep -v '^#' "$table")
runnable=()
for id in "${ids[@]}"; do
  [ "${state_of[$id]}" = muxed ] && runnable+=("$id")
done

# ============================================================================
# Builds and reference runs
# ============================================================================
rm -rf "$out/ref" "$out/run"
mkdir -p "$out/ref" "$out/run"
configs=$(for id in "${runnable[@]}"; do echo "${run_of[$id]%%/*}"; done | sort -u)
build_status=0
if [ -n "$configs" ]; then
  make --no-print-directory -j"$jobs" BUILD="$out" SIM_F="$out/jl2_sim.f" \
    $(printf "$out/tb/%s/Vjl2_tb_top " $configs) > "$out/build.log" 2>&1 || build_status=1
  grep '^build testbench' "$out/build.log"
  [ $build_status -eq 0 ] || tail -40 "$out/build.log"
fi

# Each test runs once with select 0, which must pass and gives the
# processor time up to the cycle watchdog. A list line gives the plusargs
# as words of their own.
for id in "${runnable[@]}"; do
  IFS=/ read -r config test seed <<< "${run_of[$id]}"
  echo "$config ${test%%+*} $seed $(echo "${test#"${test%%+*}"}" | sed 's/+/ +/g')"
done | sort -u > "$out/ref/runs.list"
if [ $build_status -eq 0 ] && [ -s "$out/ref/runs.list" ]; then
  TEST_OUT=$out/ref TEST_JOBS=$jobs dv/tb/run_tests.sh "$out" "$out/ref/runs.list" > "$out/ref.log"
fi

# ============================================================================
# Mutant runs
# ============================================================================
# A run is limited to MUTANT_CPU_MARGIN times the processor time that the
# reference takes up to the watchdog (at least MUTANT_CPU_MIN s), so a load
# on the machine cannot stop it early, and to MUTANT_WALL_FACTOR times that
# in wall time. A fired cycle watchdog is a kill, either limit is a failure.
run_one() {
  local out=$1 id=$2 config=$3 test=$4 seed=$5 cpu_limit=$6 wall_limit=$7
  local name=${test%%+*} log=$out/run/$id.log rc plusargs
  read -r -a plusargs <<< "$(echo "${test#"$name"}" | sed 's/+/ +/g')"
  local TIMEFORMAT='%R %U %S'
  { time { (ulimit -S -t "$cpu_limit"
    exec timeout "$wall_limit" "$out/tb/$config/Vjl2_tb_top" +MUTANT="$id" +TEST="$name" +SEED="$seed" \
      +verilator+seed+"$seed" +verilator+rand+reset+2 "${plusargs[@]}") > "$log" 2>&1; }; } 2> "$out/run/$id.time"
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "wall-clock limit" > "$out/run/$id.result"
  elif [ $rc -eq 152 ]; then
    echo "processor-time limit" > "$out/run/$id.result"
  elif grep -q "^PASS $name\$" "$log"; then
    echo "survived" > "$out/run/$id.result"
  else
    echo "killed" > "$out/run/$id.result"
  fi
}
export -f run_one

declare -A problem_of
: > "$out/run/jobs"
for id in "${runnable[@]}"; do
  IFS=/ read -r config test seed <<< "${run_of[$id]}"
  ref=$out/ref/$config.$test.$seed
  if [ $build_status -ne 0 ]; then
    problem_of[$id]="build of $config failed ($out/build.log)"
    continue
  elif [ "$(cat "$ref.result" 2>/dev/null)" != PASS ]; then
    problem_of[$id]="reference run fails ($ref.log)"
    continue
  fi
  limits=$(awk -v margin="$cpu_margin" -v floor="$cpu_min" '
    NR == FNR { if (/^[0-9.]+ [0-9.]+ [0-9.]+$/) cpu = $2 + $3; next }
    /^cycles [0-9]+, watchdog [0-9]+$/ { cycles = $2 + 0; watchdog = $4 + 0 }
    END {
      if (cycles == 0 || watchdog == 0) exit 1
      limit = margin * cpu * (watchdog > cycles ? watchdog : cycles) / cycles
      printf "%d %d", cpu + 1, (limit > floor ? limit : floor) + 1 }' "$ref.time" "$ref.log") || {
    problem_of[$id]="no cycle count in the reference run ($ref.log)"
    continue
  }
  read -r cpu limit <<< "$limits"
  echo "$cpu $id $config $test $seed $limit $((limit * wall_factor))" >> "$out/run/jobs"
done
# Longest reference first, so the slowest rows do not trail at the end
sort -k1,1nr "$out/run/jobs" | cut -d' ' -f2- |
  xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' run_one "$out"

# ============================================================================
# Results against the table
# ============================================================================
killed=0
survived=0
equivalent=0
lost=0
bad=0
for id in "${ids[@]}"; do
  recorded=${recorded_of[$id]}
  where=${where_of[$id]}
  case ${state_of[$id]} in
    muxed)
      seen=${problem_of[$id]:-$(cat "$out/run/$id.result" 2>/dev/null || echo "no result")}
      ;;
    found)
      seen=$recorded
      [ "$recorded" = lost ] && seen="found again at $where"
      ;;
    lost)
      seen=lost
      ;;
    *)
      seen="${state_of[$id]} at $where"
      ;;
  esac
  line="mutant $id: $seen"
  case $seen in
    killed | survived) line="$line, ${test_of[$id]}, ${form_of[$id]} at $where" ;;
  esac
  if [ "$seen" = "$recorded" ]; then
    case $seen in
      killed) killed=$((killed + 1)) ;;
      survived) survived=$((survived + 1)) ;;
      equivalent) equivalent=$((equivalent + 1)) line="$line, not run" ;;
      lost) lost=$((lost + 1)) line="$line, not run" ;;
    esac
    echo "$line"
  else
    bad=$((bad + 1))
    echo "$line, recorded as $recorded"
  fi
done
[ $mux_status -ne 0 ] && grep -v ': muxed \|: found \|: lost ' "$out/mux.log"
echo "mutants: $killed killed, $survived survived (listed), $equivalent equivalent (not run)," \
  "$lost lost (not run), $bad not as recorded"
[ $bad -eq 0 ] && [ $mux_status -eq 0 ]
