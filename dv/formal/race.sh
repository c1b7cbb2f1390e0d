#!/usr/bin/env bash
# ============================================================================
# race.sh : induction and pdr of one property, first result wins
# ============================================================================
# Usage: race.sh <build dir> <property>
# The jobs <property>_ind and <property>_pdr of jl2_fv.sby start together.
# The first to end with PASS or FAIL decides, and the other is stopped. Each
# job runs in its own process group, so stopping it ends its solvers too.
set -u
build=$1
prop=$2
here=$(cd "$(dirname "$0")" && pwd)
rel=$(realpath --relative-to="$here" "$build")

declare -A pid
for engine in ind pdr; do
  job=${prop}_${engine}
  rm -f "$build/$job.stopped"
  (cd "$here" && exec setsid sby -f -d "$rel/$job" jl2_fv.sby "$job") > "$build/$job.log" 2>&1 &
  pid[$engine]=$!
done

status_of() {
  if [ -f "$build/$1/status" ]; then awk 'NR == 1 {print $1}' "$build/$1/status"; else echo NONE; fi
}

left="ind pdr"
while [ -n "$left" ]; do
  running=()
  for engine in $left; do running+=("${pid[$engine]}"); done
  wait -n "${running[@]}" 2> /dev/null
  still=
  for engine in $left; do
    if kill -0 "${pid[$engine]}" 2> /dev/null; then
      still="$still $engine"
      continue
    fi
    s=$(status_of "${prop}_$engine")
    if [ "$s" = PASS ] || [ "$s" = FAIL ]; then
      for other in $left; do
        [ "$other" = "$engine" ] && continue
        if kill -0 "${pid[$other]}" 2> /dev/null; then
          kill -TERM -- "-${pid[$other]}" 2> /dev/null
          echo "stopped after ${prop}_$engine ended $s" > "$build/${prop}_$other.stopped"
        fi
      done
      wait
      exit 0
    fi
  done
  left=$still
done
