#!/usr/bin/env bash
# Apply each mutant of the table to a copy of the tree and run the test named in its row.
# usage: dv/mutants/run.sh [UNIT...]   (no unit: every row)
# A mutant is killed when its test reports a failure; a build error is no kill.
set -uo pipefail
cd "$(dirname "$0")/../.."

table=${MUTANT_TABLE:-dv/mutants/table.tsv}
waived=dv/mutants/waived.txt
out=${MUTANT_OUT:-build/mutants}
# Each running copy holds a build of its own, so the jobs are capped to keep the disk in bounds
jobs=${MUTANT_JOBS:-$(( $(nproc) < 16 ? $(nproc) : 16 ))}
units=("$@")
mkdir -p "$out"
rm -f "$out"/*.verdict

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test_name=$6
  local copy=$out/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r Makefile rtl dv tools lint sw syn "$copy"/
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed -E 's/^\s+//')
  if [[ $current != "$old" ]]; then
    local hits
    hits=$(grep -c -F -x -e "$old" <(sed -E 's/^\s+//' "$copy/$file"))
    if [[ $hits != 1 ]]; then
      echo "$id GONE line no longer found" > "$out/$id.verdict"
      rm -rf "$copy"
      return
    fi
    line=$(sed -E 's/^\s+//' "$copy/$file" | grep -n -F -x -e "$old" | cut -d: -f1)
  fi
  OLD="$old" NEW="$new" LINE="$line" python3 - "$copy/$file" <<'PY'
import os, sys
path = sys.argv[1]
lines = open(path).read().split("\n")
index = int(os.environ["LINE"]) - 1
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + os.environ["NEW"]
open(path, "w").write("\n".join(lines))
PY
  local target build
  case $test_name in
    unit_*) target=unit-${test_name#unit_}; build=compile-unit-${test_name#unit_} ;;
    top_x1_*) target=x1-test_x1_${test_name#top_x1_}; build=compile-x1 ;;
    top_x4_*) target=x4-test_x4_${test_name#top_x4_}; build=compile-x4 ;;
    top_hn_*) target=hn-test_hn_${test_name#top_hn_}; build=compile-hn ;;
    *) echo "$id ERROR unknown test $test_name" > "$out/$id.verdict"; return ;;
  esac
  if ! make -C "$copy" --no-print-directory "$build" > "$copy/build.log" 2>&1; then
    echo "$id NOBUILD mutant does not build, row to be removed" > "$out/$id.verdict"
    tail -40 "$copy/build.log" > "$out/$id.log"
    rm -rf "$copy"
    return
  fi
  # A hang is cut off by wall-clock time; that is reported, never counted as a kill
  timeout "${MUTANT_TIMEOUT:-900}" make -C "$copy" --no-print-directory "$target" \
    > "$copy/run.log" 2>&1
  if [[ $? == 124 ]]; then
    echo "$id ERROR wall-clock time-out, no kill" > "$out/$id.verdict"
    tail -40 "$copy/run.log" > "$out/$id.log"
    rm -rf "$copy"
    return
  fi
  local results
  results=$(cat "$copy"/build/test/*.result 2>/dev/null)
  if [[ -z $results ]]; then
    echo "$id ERROR no result (build error is no kill)" > "$out/$id.verdict"
  elif grep -q '^FAIL' <<< "$results"; then
    echo "$id KILLED" > "$out/$id.verdict"
  else
    echo "$id SURVIVED" > "$out/$id.verdict"
  fi
  # Only the results and the end of the run's log are kept
  { printf '%s\n' "$results"; tail -40 "$copy/run.log"; } > "$out/$id.log"
  rm -rf "$copy"
}
export -f run_one
export out

# A row belongs to the folder of its file, and also to a block named by the file (ckb_BLOCK*.sv)
in_units() {
  local file=$1 unit
  local folder base
  folder=$(cut -d/ -f2 <<< "$file")
  base=$(basename "$file" .sv)
  for unit in "${units[@]}"; do
    [[ $folder == "$unit" || $base == "ckb_$unit" || $base == "ckb_${unit}_"* ]] && return 0
  done
  return 1
}

tail -n +2 "$table" | while IFS=$'\t' read -r id file line kind old new test_name; do
  if ((${#units[@]})) && ! in_units "$file"; then
    continue
  fi
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "$test_name"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

status=0
killed=0
total=0
for verdict in "$out"/*.verdict; do
  [[ -e $verdict ]] || continue
  total=$((total + 1))
  read -r id state rest < "$verdict"
  case $state in
    KILLED) killed=$((killed + 1)) ;;
    GONE | NOBUILD) echo "$id: $rest" ;;
    SURVIVED)
      if grep -q "^$id " "$waived" 2>/dev/null; then
        echo "$id: survived, waived ($(grep "^$id " "$waived" | cut -d' ' -f2-))"
      else
        echo "$id: SURVIVED"
        status=1
      fi
      ;;
    *) echo "$id: $state $rest"; status=1 ;;
  esac
done
echo "mutants: $killed of $total killed"
((total > 0)) || { echo "no mutant ran"; status=1; }
exit $status
