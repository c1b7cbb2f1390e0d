#!/usr/bin/env bash
# ============================================================================
# run.sh : equivalence proofs of surviving mutants with eqy
# ============================================================================
# Each row named in rows.list (or on the command line) is applied to a copy
# of rtl/ under build/eqy, by the same nearest-line rule as the mutant runs.
# For every shipped build of the Makefile, jl2_top is elaborated with the
# build's parameters and eqy compares the unit below it in the copy with the
# same unit in the sources. The RAM macros are read as black boxes in both.
# A row is proved only when eqy ends with PASS on every build. A failed,
# undecided or broken run fails the target.
#
# Partitions are proved with the sby strategy (smtbmc, k-induction). The sat
# strategy of this eqy passes every partition that holds a register of the
# gate, whatever it computes: it asks for an undefined initial state and a
# defined $anyinit at once, so the solver finds no model to refute. A planted
# difference is therefore proved first and must fail, or no row is run.
set -u
cd "$(dirname "$0")/../../.."
table=dv/mutants/mutants.tsv
list=dv/formal/eqy/rows.list
out=$PWD/build/eqy
EQY=${EQY:-eqy}
mkdir -p "$out"

if [ $# -gt 0 ]; then
  rows=("$@")
else
  mapfile -t rows < <(sed -e 's/#.*//' "$list" | awk 'NF >= 2 {print $1}')
fi
command -v "$EQY" > /dev/null || { echo "eqy: $EQY not found"; exit 1; }

# Prover settings of every run
strategy() {
  echo "[strategy sby]"
  echo "use sby"
  echo "depth 10"
  echo "engine smtbmc yices"
}

# Control: a register that loads the inverse of its input must not pass
control=$out/control
rm -rf "$control"
mkdir -p "$control"
{
  echo "module control (input clk, input rst_n, input d, output reg q);"
  echo "  always @(posedge clk) if (!rst_n) q <= 1'b0; else q <= d;"
  echo "endmodule"
} > "$control/gold.v"
sed 's/q <= d;/q <= ~d;/' "$control/gold.v" > "$control/gate.v"
{
  echo "[gold]"
  echo "read_verilog gold.v"
  echo "prep -top control"
  echo
  echo "[gate]"
  echo "read_verilog gate.v"
  echo "prep -top control"
  echo
  strategy
} > "$control/control.eqy"
(cd "$control" && "$EQY" -f -j 1 -d run control.eqy) > "$control/control.log" 2>&1
if grep -q "DONE (FAIL" "$control/control.log"; then
  echo "eqy: planted control difference found"
else
  echo "eqy: planted control difference not found, no proof can be trusted, see $control/control.log"
  exit 1
fi
if [ ${#rows[@]} -eq 0 ]; then
  echo "eqy: no rows listed in $list"
  exit 0
fi

sources=$(sed -e 's/#.*//' rtl/jl2_rtl.f | grep -v '^+' | awk 'NF')
macros=$(ls rtl/ram/sim/fakeregfile_*.v)

builds=$(awk '/^BUILDS *:=/ {for (i = 3; i <= NF; i++) print $i}' Makefile)

# Parameters of a shipped build as hierarchy options
chparams() {
  awk -v b="PARAMS_$1" '$1 == b {for (i = 3; i <= NF; i++) {split($i, p, "="); printf "-chparam %s %s ", p[1], p[2]}}' Makefile
}

# Read script of one side: the unit as elaborated below jl2_top
reader() {
  local root=$1 unit=$2 name=$3 params=$4 f
  for f in $sources; do echo "read_verilog -I $PWD/rtl/include $root/$f"; done
  for f in $macros; do echo "read_verilog -lib $PWD/$f"; done
  echo "hierarchy -top jl2_top $params"
  echo "rename $name dut_$unit"
  echo "hierarchy -top dut_$unit"
  echo "prep -top dut_$unit"
}

# Name the unit gets below jl2_top with these parameters
derived() {
  local unit=$1 params=$2 script=$3 f
  {
    for f in $sources; do echo "read_verilog -I $PWD/rtl/include $PWD/$f"; done
    for f in $macros; do echo "read_verilog -lib $PWD/$f"; done
    echo "hierarchy -top jl2_top $params"
    echo "ls"
  } > "$script"
  yosys -s "$script" 2> /dev/null |
    awk -v u="$unit" '{n = split($1, part, "\\"); for (i = 1; i <= n; i++) if (part[i] == u) print $1}' | head -1
}

failed=0
for id in "${rows[@]}"; do
  unit=$(sed -e 's/#.*//' "$list" | awk -v id="$id" '$1 == id {print $2}')
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  if [ -z "$unit" ] || [ -z "$row" ]; then
    echo "mutant $id: no unit in $list or no row in $table"
    failed=$((failed + 1))
    continue
  fi
  IFS=$'\t' read -r _ where _ _ old new _ <<< "$row"
  file=${where%%:*}
  line=${where##*:}
  work=$out/$id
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
  for build in $builds; do
    params=$(chparams "$build")
    name=$(derived "$unit" "$params" "$work/$build.names.ys")
    if [ -z "$name" ]; then
      echo "mutant $id: $unit not found below jl2_top in build $build"
      continue
    fi
    {
      echo "[gold]"
      reader "$PWD" "$unit" "$name" "$params"
      echo
      echo "[gate]"
      reader "$work/gate" "$unit" "$name" "$params"
      echo
      strategy
    } > "$work/$build.eqy"
    (cd "$work" && timeout "${EQY_TIMEOUT:-3600}" "$EQY" -f -j 1 -d "$build" "$build.eqy") \
      > "$work/$build.log" 2>&1
    if grep -q "DONE (PASS" "$work/$build.log" && [ -f "$work/$build/PASS" ]; then
      proved=$((proved + 1))
      echo "mutant $id: $unit equivalent in build $build"
    else
      echo "mutant $id: $unit not proved in build $build, see $work/$build.log"
      grep -E "Failed to prove|DONE" "$work/$build.log" | head -5
    fi
  done
  nbuilds=$(echo $builds | wc -w)
  if [ $proved -eq "$nbuilds" ]; then
    echo "mutant $id: proved equivalent in all $nbuilds builds ($file:$target)"
  else
    failed=$((failed + 1))
    echo "mutant $id: proved in $proved of $nbuilds builds"
  fi
done
echo "${#rows[@]} rows, $failed not proved"
[ $failed -eq 0 ]
