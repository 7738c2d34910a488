#!/usr/bin/env bash
# Draw one-line faults for a unit and append them to the mutant table.
# usage: dv/mutants/draw.sh [--table FILE] [--kind control|data] UNIT[,UNIT...] COUNT TEST
# UNIT is a folder of rtl/, or a block held in rtl/*/ckb_UNIT.sv and rtl/*/ckb_UNIT_*.sv.
# Half of the lines come from control logic (conditions, handshakes, states), half from the rest,
# or all from one kind with --kind. The draw is seeded, so the same tree gives the same rows.
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/table.tsv
only_kind=""
while [[ $# -gt 0 && $1 == --* ]]; do
  case $1 in
    --table) table=$2 ;;
    --kind) only_kind=$2 ;;
    *) echo "unknown option $1" >&2; exit 1 ;;
  esac
  shift 2
done
[[ -z $only_kind || $only_kind == control || $only_kind == data ]] ||
  { echo "kind is control or data, not $only_kind" >&2; exit 1; }
(($# == 3)) || { echo "usage: draw.sh [--table FILE] [--kind control|data] UNIT[,UNIT...] COUNT TEST" >&2; exit 1; }

unit_list=$1
count=$2
test_name=$3
seed=${MUTANT_SEED:-20261220}

# Operators in a fixed order: the first that applies to the drawn line is used
from_ops=('==' '!=' '&&' '||' "1'b1" "1'b0" ' + 1' ' & ' ' | ' "'0" "'1" ' !' ' ~')
to_ops=('!=' '==' '||' '&&' "1'b0" "1'b1" ' - 1' ' | ' ' & ' "'1" "'0" ' ' ' ')

pick_operator() {
  local text=$1
  for i in "${!from_ops[@]}"; do
    if [[ $text == *"${from_ops[$i]}"* ]]; then
      echo "$i"
      return 0
    fi
  done
  return 1
}

files=()
IFS=, read -r -a units <<< "$unit_list"
for unit in "${units[@]}"; do
  if [[ -d rtl/$unit ]]; then
    found=(rtl/"$unit"/*.sv)
  else
    found=($(ls rtl/*/ckb_"$unit".sv rtl/*/ckb_"$unit"_*.sv 2>/dev/null || true))
  fi
  ((${#found[@]})) || { echo "no files for unit $unit" >&2; exit 1; }
  files+=("${found[@]}")
done

# Every line of an assertion, assumption or cover statement, to the parenthesis that closes it,
# and of property and sequence blocks, as FILE:LINE
checks() {
  awk '
    FNR == 1 { depth = 0; inside = 0; block = 0 }
    /^[ \t]*(property|sequence)[ \t]/ { block = 1 }
    block { print FILENAME ":" FNR; if ($0 ~ /end(property|sequence)/) block = 0; next }
    !inside && /`CKB_(ASSERT|COVER)|(^|[^a-z_])(assert|assume|cover)([^a-z_]|$)/ { inside = 1; depth = 0 }
    inside {
      print FILENAME ":" FNR
      depth += gsub(/\(/, "(") - gsub(/\)/, ")")
      if (depth <= 0) inside = 0
    }
  ' "${files[@]}"
}

# Code lines only: no comments, declarations, checks, ports or instance connections
candidates() {
  grep -nH -E "==|!=|&&|\|\||1'b[01]| \+ 1| & | \| |'[01]| !| ~" "${files[@]}" |
    grep -v -E ':[0-9]+:\s*(//|`CKB|input|output|logic|localparam|parameter|typedef|\.[a-z_]+\s*\()' |
    grep -v -E 'assert|cover|assume' |
    awk -F: 'NR == FNR { check[$0] = 1; next } !check[$1 ":" $2]' <(echo; checks) - || true
}

control_re='if \(|case|_valid|_ready|state|\?|_en|_q <=|_d ='
[[ -f $table ]] || printf 'id\tfile\tline\tkind\told\tnew\ttest\n' > "$table"
next_id=$(($(tail -n +2 "$table" | wc -l) + 1))

half=$((count / 2))
for kind in control data; do
  if [[ $kind == control ]]; then
    want=$((count - half))
    pool=$(candidates | grep -E "$control_re" || true)
  else
    want=$half
    pool=$(candidates | grep -v -E "$control_re" || true)
  fi
  if [[ -n $only_kind && $kind == "$only_kind" ]]; then
    want=$count
  elif [[ -n $only_kind ]]; then
    want=0
  fi
  ((want > 0)) || continue
  [[ -n $pool ]] || { echo "no $kind lines in $unit_list" >&2; exit 1; }
  drawn=0
  while IFS= read -r row && ((drawn < want)); do
    file=${row%%:*}
    rest=${row#*:}
    line=${rest%%:*}
    text=${rest#*:}
    grep -q -P "^[^\t]*\t${file//./\\.}\t${line}\t" "$table" && continue
    op=$(pick_operator "$text") || continue
    new=${text/"${from_ops[$op]}"/"${to_ops[$op]}"}
    old_trim=$(sed -E 's/^\s+//' <<< "$text")
    new_trim=$(sed -E 's/^\s+//' <<< "$new")
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next_id" "$file" "$line" "$kind" "$old_trim" \
      "$new_trim" "$test_name" >> "$table"
    next_id=$((next_id + 1))
    drawn=$((drawn + 1))
  done < <(shuf --random-source=<(yes "$seed") <<< "$pool")
done
