#!/usr/bin/env bash
# ============================================================================
# draw.sh : draw the mutant lines and write the mutant table
# ============================================================================
# Run once. Later draws only append rows, so an existing table is never
# rewritten.
set -eu
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
count=${1:-30}
seed=${2:-jinju-l2}
shift $(( $# > 2 ? 2 : $# ))
# Source files to draw from, every RTL file by default
files=("$@")
[ ${#files[@]} -eq 0 ] && files=(rtl/*.v rtl/ram/jl2_sram_1r1w.v)

# Unit of each file and the test that must catch its faults
declare -A test_of=(
  [jl2_req_pipe]=partial_store [jl2_req_decide]=store_miss [jl2_req_data]=amo
  [jl2_replay_q]=store_miss [jl2_amo_alu]=amo [jl2_plru]=evict_dirty
  [jl2_mshr]=load_miss [jl2_mshr_entry]=load_miss [jl2_victim_buf]=evict_dirty
  [jl2_snoop]=snp_m_o [jl2_inv_queue]=snp_s_inv_queued [jl2_fabric_if]=load_miss
  [jl2_core_if]=load_hit [jl2_data_ctrl]=partial_store [jl2_tag_array]=load_hit
  [jl2_regs]=apb_regs [jl2_sram_1r1w]=load_hit [jl2_top]=load_miss
)

# Operator list, old#new, first match on the line is replaced
ops=(' == # != ' ' != # == ' ' && # || ' ' || # && ' " >= # > " " < # <= " \
  " - 1'b1# + 1'b1" " + 1'b1# - 1'b1" "= 1'b1;#= 1'b0;" "= 1'b0;#= 1'b1;" ' & # | ' ' | # & ' \
  '(!#(' ' ? # ?~ ')

mutate() {
  local text=$1 op from to
  for op in "${ops[@]}"; do
    from=${op%%#*}
    to=${op#*#}
    if [[ $text == *"$from"* ]]; then
      printf '%s\n' "${text/"$from"/"$to"}"
      return 0
    fi
  done
  return 1
}

# Candidate lines: statements, not declarations, comments or port lists
candidates() {
  grep -HnE '(<=|=|if \(|\?)' "${files[@]}" |
    grep -vE ':[0-9]+:\s*(//|input|output|parameter|localparam|wire \[|reg |integer|genvar|`)' |
    grep -vE '<= *\{|^\S+:\s*\.|:[0-9]+:\s*for \('
}

# Control lines decide valid, ready, grant, state or a branch
is_control() {
  [[ $1 =~ (if\ \(|valid|ready|grant|state|_en|hold|busy|full|empty|phase|park|wake|\?) ]]
}

pick() {
  local want=$1 need=$2 got=0 file line text new unit
  while IFS=: read -r file line text && [ $got -lt "$need" ]; do
    if is_control "$text"; then kind=control; else kind=data; fi
    [ "$kind" = "$want" ] || continue
    new=$(mutate "$text") || continue
    unit=$(basename "$file" .v)
    grep -qF "$file:$line	" "$table" 2>/dev/null && continue
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$(( ++next ))" "$file:$line" "$kind" \
      "${test_of[$unit]:-load_miss}" "$(echo "$text" | sed 's/^ *//')" \
      "$(echo "$new" | sed 's/^ *//')" "not run" >> "$table"
    got=$((got + 1))
  done < <(candidates | shuf --random-source=<(yes "$seed"))
}

if [ ! -f "$table" ]; then
  {
    echo '# ============================================================================'
    echo '# mutants.tsv : deliberate test bugs, applied to RTL copies only'
    echo '# ============================================================================'
    printf 'id\tline\tkind\ttest\told\tnew\tresult\n'
  } > "$table"
fi
# New rows are numbered from FIRST_ID when given, else after the last row
next=$(awk -F'\t' '$1 ~ /^[0-9]+$/ && $1 + 0 > max {max = $1 + 0} END {print max + 0}' "$table")
[ -n "${FIRST_ID:-}" ] && next=$((FIRST_ID - 1))
pick control $((count / 2))
pick data $((count - count / 2))
echo "$table: $(grep -c '^[0-9]' "$table") rows"
