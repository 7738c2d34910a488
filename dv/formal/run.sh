#!/bin/sh
# Runs the proof tasks of every proof file given (by default the write engine's and the home
# node's) and lists each task's result and run time.
set -u

out=${1:-build/formal}
jobs=${2:-8}
proofs="dv/formal/ckb_wr.sby dv/formal/ckb_hn_lock.sby dv/formal/ckb_hn_arb.sby"
[ $# -gt 2 ] && shift 2 || set -- $proofs

mkdir -p "$out"
rm -f "$out/summary.txt" "$out/rerun.txt"

# The proof files run side by side, so that short tasks of one fill the cores the other leaves
for sby_file in "$@"; do
  name=$(basename "$sby_file" .sby)
  sby -f -j "$jobs" --prefix "$out/$name" "$sby_file" > "$out/$name.log" 2>&1 &
done
wait

# Yosys was seen to crash now and then while building the lock unit's model. A task that ends in
# ERROR (the tool stopped without a verdict) is run once more on its own, after the others, and
# only that second verdict counts. A FAIL is never rerun.
rerun=""
for sby_file in "$@"; do
  name=$(basename "$sby_file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/s/ .*//p;}' "$sby_file")
  for task in $tasks; do
    file="$out/${name}_$task/status"
    [ -f "$file" ] && read -r result rest < "$file" && [ "$result" = ERROR ] || continue
    echo "$task ended in ERROR, run once more" >> "$out/rerun.txt"
    rerun="$rerun $task"
    sby -f -j "$jobs" --prefix "$out/$name" "$sby_file" "$task" > "$out/${name}_$task.rerun.log" 2>&1
  done
done

# A task without a status file, or with any status but PASS, fails the run
for sby_file in "$@"; do
  name=$(basename "$sby_file" .sby)
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/s/ .*//p;}' "$sby_file")
  [ -n "$tasks" ] || printf '%-20s %-8s %s s\n' "$name" MISSING -
  for task in $tasks; do
    file="$out/${name}_$task/status"
    result=MISSING
    secs=-
    if [ -f "$file" ]; then
      read -r result rc secs < "$file"
    fi
    note=""
    case " $rerun " in *" $task "*) note=" (second run, the first ended in ERROR)" ;; esac
    printf '%-20s %-8s %s s%s\n' "$task" "$result" "$secs" "$note"
  done
done | tee "$out/summary.txt"

# A task that fails and is listed in dv/known_failures.txt as formal.TASK is reported, not failed
status=0
[ -s "$out/summary.txt" ] || status=1
while read -r task result rest; do
  [ "$result" = PASS ] && continue
  if grep -q "^formal\.$task " dv/known_failures.txt 2>/dev/null && [ "$result" = FAIL ]; then
    echo "known failure: $task"
  else
    status=1
  fi
done < "$out/summary.txt"
exit $status
