#!/usr/bin/env bash
# ============================================================================
# run.sh : reset-convergence proofs of mutant rows
# ============================================================================
# A row that changes a reset value, or any value that is rewritten soon after
# reset, cannot be matched register by register, so it is proved here from
# reset. Each line of rows.list names the row, the unit that holds its line,
# the cycle k after reset by which every register must agree, the builds to
# run and the result expected. A control line (differs) must be told apart,
# which shows that the check can fail.
#
# The row is applied to a copy of rtl/ under build/miter. Both copies of the
# unit are flattened with the behavioural RAM models (so nothing is a black
# box), and Yosys builds a miter of the two with shared inputs. yosys-smtbmc
# then checks, from any power-up state that is the same in both copies:
#   - rst_n low in cycle 0 and high from cycle 1 on,
#   - every output equal in cycles 0 to k,
#   - every register (memory words included) equal in cycle k.
#
# Why the bounded check is a complete proof: the two copies are the same
# deterministic machine apart from the row and see the same inputs. If all
# registers agree in cycle k on every input sequence, the next states and
# outputs agree in every later cycle by induction, so no input sequence can
# tell the copies apart. A later reset reproduces cycle 0 with registers that
# agree, which is a case of the same check. Registers without reset, memory
# words included, get the same unknown power-up value in both copies, which
# is the assumption named above. A failing check is a disproof of the
# convergence and prints the first cycle and the outputs or registers that
# differ.
set -u
cd "$(dirname "$0")/../../.."
table=dv/mutants/mutants.tsv
list=dv/formal/miter/rows.list
out=$PWD/build/miter
SMTBMC=${SMTBMC:-yosys-smtbmc}
SOLVER=${MITER_SOLVER:-bitwuzla}
mkdir -p "$out"

# Entries of the list, all or those of the rows named
mapfile -t entries < <(sed -e 's/#.*//' "$list" | awk -v ids=" $* " 'NF >= 5 && (ids == "  " || index(ids, " " $1 " "))')
command -v yosys > /dev/null || { echo "miter: yosys not found"; exit 1; }
command -v "$SMTBMC" > /dev/null || { echo "miter: $SMTBMC not found"; exit 1; }
[ ${#entries[@]} -gt 0 ] || { echo "miter: no rows to prove"; exit 1; }

sources=$(sed -e 's/#.*//' rtl/jl2_sim.f | grep -v '^+' | awk 'NF')
all_builds=$(awk '/^BUILDS *:=/ {for (i = 3; i <= NF; i++) print $i}' Makefile)

# Parameters of a shipped build as hierarchy options
chparams() {
  awk -v b="PARAMS_$1" '$1 == b {for (i = 3; i <= NF; i++) {split($i, p, "="); printf "-chparam %s %s ", p[1], p[2]}}' Makefile
}

# Name the unit gets below jl2_top with these parameters
derived() {
  local unit=$1 params=$2 script=$3 f
  if [ "$unit" = jl2_top ]; then
    echo jl2_top
    return
  fi
  {
    for f in $sources; do echo "read_verilog -D FORMAL -I $PWD/rtl/include $PWD/$f"; done
    echo "hierarchy -top jl2_top $params"
    echo "ls"
  } > "$script"
  yosys -s "$script" 2> /dev/null |
    awk -v u="$unit" '{n = split($1, part, "\\"); for (i = 1; i <= n; i++) if (part[i] == u) print $1}' | head -1
}

# Read script of one side, flattened with memories as registers. FORMAL
# leaves out the random power-up rows of the register-file model, so its
# rows start free like every other register.
reader() {
  local root=$1 side=$2 name=$3 params=$4 f
  for f in $sources; do echo "read_verilog -D FORMAL -I $PWD/rtl/include $root/$f"; done
  echo "hierarchy -top jl2_top $params"
  [ "$name" != jl2_top ] && echo "rename $name jl2_unit_$side" || echo "rename jl2_top jl2_unit_$side"
  echo "hierarchy -top jl2_unit_$side"
  echo "proc; flatten; memory -nordff; opt_clean; async2sync; dffunmap"
  echo "rename jl2_unit_$side $side"
  echo "tee -q -o $dir/$side.regs select -list t:\$dff %x:+[Q] t:\$dff %d w:* %i"
  echo "tee -q -o $dir/$side.unnamed select -list t:\$dff t:\$dff %x:+[Q] t:\$dff %d w:* %i %x:+[Q] t:\$dff %i %d"
  echo "design -stash $side"
}

failed=0
for entry in "${entries[@]}"; do
  read -r id unit steps builds expect <<< "$entry"
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$row" ]; then
    echo "mutant $id: no row in $table"
    failed=$((failed + 1))
    continue
  fi
  [ "$builds" = all ] && builds=$all_builds
  builds=${builds//,/ }
  IFS=$'\t' read -r _ where _ _ old new _ <<< "$row"
  file=${where%%:*}
  line=${where##*:}
  work=$out/$id-$unit
  rm -rf "$work"
  mkdir -p "$work/gate"
  cp -r rtl "$work/gate/"

  # Mutant copy, by the nearest-line rule of the mutant runs
  target=$(dv/mutants/apply.sh "$file" "$line" "$old" "$new" "$work/gate/$file")
  case $? in
    0) ;;
    2)
      echo "mutant $id: line gone from $file"
      failed=$((failed + 1))
      continue
      ;;
    *)
      echo "mutant $id: not applied to $file"
      failed=$((failed + 1))
      continue
      ;;
  esac

  proved=0
  differ=0
  nbuilds=0
  for build in $builds; do
    nbuilds=$((nbuilds + 1))
    dir=$work/$build
    mkdir -p "$dir"
    params=$(chparams "$build")
    name=$(derived "$unit" "$params" "$dir/names.ys")
    if [ -z "$name" ]; then
      echo "mutant $id: $unit not found below jl2_top in build $build"
      continue
    fi

    # Miter of the two copies
    {
      reader "$PWD" gold "$name" "$params"
      reader "$work/gate" gate "$name" "$params"
      echo "design -copy-from gold -as gold gold"
      echo "design -copy-from gate -as gate gate"
      echo "miter -equiv -flatten -make_assert gold gate miter"
      echo "hierarchy -top miter"
      echo "setattr -set keep 1 t:\$dff %x:+[Q] t:\$dff %d"
      echo "opt -fast"
      echo "dffunmap"
      echo "write_smt2 -wires $dir/miter.smt2"
    } > "$dir/miter.ys"
    if ! yosys -q -l "$dir/miter.log" -s "$dir/miter.ys" > /dev/null 2>&1; then
      echo "mutant $id: miter not built in build $build, see $dir/miter.log"
      continue
    fi

    # Every register must have a name on both sides, or its power-up value
    # cannot be tied to its twin
    if [ -s "$dir/gold.unnamed" ] || [ -s "$dir/gate.unnamed" ]; then
      echo "mutant $id: registers without a name in build $build, see $dir/*.unnamed"
      continue
    fi
    sed 's#^gold/##' "$dir/gold.regs" | sort > "$dir/gold.names"
    sed 's#^gate/##' "$dir/gate.regs" | sort > "$dir/gate.names"
    if ! cmp -s "$dir/gold.names" "$dir/gate.names"; then
      echo "mutant $id: the two copies have different registers in build $build"
      diff "$dir/gold.names" "$dir/gate.names" | head -5
      continue
    fi

    # A register without a load is removed by the optimizer and cannot
    # tell the copies apart, so only those left in the model are tied
    grep -o '^; yosys-smt2-\(wire\|register\) [^ ]*' "$dir/miter.smt2" | awk '{print $3}' |
      sort -u > "$dir/model.names"
    sed 's/^/gold./' "$dir/gold.names" | sort > "$dir/gold.full"
    sed 's/^/gate./' "$dir/gold.names" | sort > "$dir/gate.full"
    comm -12 "$dir/gold.full" "$dir/model.names" | sed 's/^gold\.//' > "$dir/gold.kept"
    comm -12 "$dir/gate.full" "$dir/model.names" | sed 's/^gate\.//' > "$dir/gate.kept"
    comm -12 "$dir/gold.kept" "$dir/gate.kept" > "$dir/both.kept"
    dropped=$(($(wc -l < "$dir/gold.names") - $(wc -l < "$dir/both.kept")))

    # Power-up, reset and the check in cycle k
    {
      echo "initial"
      awk '{print "assume (= [gold." $1 "] [gate." $1 "])"}' "$dir/both.kept"
      echo "assume (not [in_rst_n])"
      echo "always 1"
      echo "assume [in_rst_n]"
      echo "state $steps"
      awk '{print "assert (= [gold." $1 "] [gate." $1 "])"}' "$dir/both.kept"
    } > "$dir/miter.smtc"
    nregs=$(wc -l < "$dir/both.kept")

    start=$(date +%s)
    # The solver is held below 4 GB of memory
    (ulimit -v 4000000
      timeout "${MITER_TIMEOUT:-3600}" "$SMTBMC" -s "$SOLVER" --presat -t $((steps + 1)) \
        --smtc "$dir/miter.smtc" --dump-vcd "$dir/trace.vcd" "$dir/miter.smt2") \
      > "$dir/smtbmc.log" 2>&1
    rc=$?
    seconds=$(($(date +%s) - start))
    if [ $rc -eq 0 ] && grep -q "Status: PASSED" "$dir/smtbmc.log"; then
      proved=$((proved + 1))
      echo "mutant $id: $unit converged by cycle $steps in build $build ($nregs registers, $dropped without a load, ${seconds} s)"
    elif grep -q "Status: FAILED" "$dir/smtbmc.log" && [ -s "$dir/trace.vcd" ]; then
      differ=$((differ + 1))
      echo "mutant $id: $unit differs in build $build (${seconds} s), trace $dir/trace.vcd"
      grep -E "Assert failed|BMC failed" "$dir/smtbmc.log" | head -3
    else
      echo "mutant $id: $unit undecided in build $build (rc $rc, ${seconds} s), see $dir/smtbmc.log"
    fi
  done
  if [ "$expect" = differs ]; then
    # Control entry: the check must find the difference in every build
    if [ $nbuilds -gt 0 ] && [ "$differ" -eq $nbuilds ]; then
      echo "mutant $id: $unit differs in $builds, as expected of this control"
    else
      failed=$((failed + 1))
      echo "mutant $id: control on $unit found a difference in $differ of $nbuilds builds"
    fi
  elif [ $nbuilds -gt 0 ] && [ $proved -eq $nbuilds ]; then
    echo "mutant $id: proved equivalent in $builds ($file:$target)"
  else
    failed=$((failed + 1))
    echo "mutant $id: proved in $proved of $nbuilds builds"
  fi
done
echo "${#entries[@]} entries, $failed not as expected"
[ $failed -eq 0 ]
