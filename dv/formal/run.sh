#!/bin/sh
# Runs the proof tasks of the write engine and lists each task's result and run time.
set -u

out=${1:-build/formal}
jobs=${2:-8}
sby_file=dv/formal/ckb_wr.sby

mkdir -p "$out"
tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/s/ .*//p;}' "$sby_file")

# One run per task, so that a task's time limit starts with the task and not while it waits
printf '%s\n' $tasks | xargs -P "$jobs" -I {} \
  sh -c 'sby -f --prefix "$1/ckb_wr" "$2" "$3" > "$1/sby_$3.log" 2>&1' sh "$out" "$sby_file" {}

# A task without a status file, or with any status but PASS, fails the run
for task in $tasks; do
  file="$out/ckb_wr_$task/status"
  result=MISSING
  secs=-
  if [ -f "$file" ]; then
    read -r result rc secs < "$file"
  fi
  printf '%-20s %-8s %s s\n' "$task" "$result" "$secs"
done | tee "$out/summary.txt"

status=0
grep -qv ' PASS ' "$out/summary.txt" && status=1
[ -s "$out/summary.txt" ] || status=1
exit $status
