#!/bin/sh
# Runs the proof tasks of the write engine and lists each task's result and run time.
set -u

out=${1:-build/formal}
jobs=${2:-8}
sby_file=dv/formal/ckb_wr.sby

mkdir -p "$out"
sby -f -j "$jobs" --prefix "$out/ckb_wr" "$sby_file" > "$out/sby.log" 2>&1

# A task without a status file, or with any status but PASS, fails the run
tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^[a-z]/s/ .*//p;}' "$sby_file")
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
