#!/usr/bin/env bash
# ============================================================================
# plru.sh : victims of the PLRU array against row 26
# ============================================================================
# Row 26 leaves PLRU rows at their power-up value, so the registers of the
# two copies never agree and run.sh cannot prove it. This script proves
# instead that both copies of jl2_plru pick the same victim at every P2
# choice, given that a way holding a line has been installed since reset.
# Each size is run twice with abc pdr: the proof must pass, and the control
# without that rule must fail. Usage: plru.sh [sets:ways ...]
set -u
cd "$(dirname "$0")/../../.."
table=dv/mutants/mutants.tsv
out=$PWD/build/miter/plru
SBY=${SBY:-sby}
sizes=("$@")
[ ${#sizes[@]} -eq 0 ] && sizes=(4:4 8:8 16:4)
command -v yosys > /dev/null || { echo "miter-plru: yosys not found"; exit 1; }
command -v "$SBY" > /dev/null || { echo "miter-plru: $SBY not found"; exit 1; }
rm -rf "$out"
mkdir -p "$out"

# Mutant copy under its own module name
row=$(awk -F'\t' '$1 == 26' "$table")
IFS=$'\t' read -r _ where _ _ old new _ <<< "$row"
file=${where%%:*}
line=${where##*:}
cp "$file" "$out/jl2_plru_gate.v"
if ! dv/mutants/apply.sh "$file" "$line" "$old" "$new" "$out/jl2_plru_gate.v" > /dev/null; then
  echo "miter-plru: row 26 not applied to $file"
  exit 1
fi
sed -i 's/^module jl2_plru /module jl2_plru_gate /' "$out/jl2_plru_gate.v"
grep -q '^module jl2_plru_gate ' "$out/jl2_plru_gate.v" || { echo "miter-plru: copy not renamed"; exit 1; }

failed=0
for size in "${sizes[@]}"; do
  sets=${size%%:*}
  ways=${size##*:}
  for job in proof control; do
    dir=$out/${sets}x${ways}_$job
    mkdir -p "$dir"
    defines=""
    [ $job = control ] && defines="-D FV_FREE_WAYS"
    if ! yosys -q -l "$dir/read.log" -p "
      read_slang $defines -I rtl/include --top jl2_plru_walk_fv -G SETS=$sets -G WAYS=$ways \
        rtl/ram/jl2_sram_1r1w.v rtl/ram/sim/*.v rtl/jl2_plru.v $out/jl2_plru_gate.v \
        dv/formal/miter/jl2_plru_walk_fv.sv
      prep -top jl2_plru_walk_fv; flatten; memory_map; opt -fast
      write_rtlil $dir/model.il" > /dev/null 2>&1; then
      echo "miter-plru: $sets sets, $ways ways not read, see $dir/read.log"
      failed=$((failed + 1))
      continue
    fi
    {
      echo "[options]"
      echo "mode prove"
      echo "timeout ${MITER_TIMEOUT:-3600}"
      echo "[engines]"
      echo "abc pdr"
      echo "[script]"
      echo "read_rtlil model.il"
      echo "opt -full"
      echo "techmap"
      echo "opt -fast"
      echo "setundef -anyseq"
      echo "[files]"
      echo "$dir/model.il"
    } > "$dir/job.sby"
    start=$(date +%s)
    (cd "$dir" && "$SBY" -f -d run job.sby) > "$dir/sby.log" 2>&1
    seconds=$(($(date +%s) - start))
    status=$(grep -ho "DONE ([A-Z]*" "$dir/sby.log" | tail -1 | sed 's/DONE (//')
    case $job:$status in
      proof:PASS)
        echo "mutant 26: same victims with $sets sets and $ways ways, abc pdr (${seconds} s)"
        ;;
      control:FAIL)
        echo "mutant 26: control with $sets sets and $ways ways fails, as expected (${seconds} s)"
        ;;
      *)
        failed=$((failed + 1))
        echo "mutant 26: $job with $sets sets and $ways ways ended ${status:-without a result} (${seconds} s), see $dir/sby.log"
        ;;
    esac
  done
done
echo "${#sizes[@]} sizes, $failed jobs not as expected"
[ $failed -eq 0 ]
