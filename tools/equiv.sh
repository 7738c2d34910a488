#!/bin/bash
# Usage: equiv.sh --work DIR --top T --files F.f --netlist N [--stages DIR] [--ignore CELLS]
#   --clock C --reset NAME=LEVEL|none --reset-cycles N --wall S --threads N --rss GB --lib L [--lib L..]
#   [--netlist-top M] [--param 'NAME=VALUE ..'] [--box 'MODULE ..'] [--apart] [--reference-only]
#   With --box, boxes are named by their parameters (box__hash, listed in WORK/in/ref.v.boxes).
#   --reference-only stops once the reference is written.
#   With --golden NETLIST in place of --files, the two netlists are compared register by register,
#   or with --free-registers after the reset.
# Exits 0 only on a proof; WORK/verdict.txt holds one PASS or FAIL line.
set -u

work=""
top=""
filelist=""
golden=""
netlist=""
stages=""
ignored=""
clock=""
reset=""
reset_cycles=""
wall=""
threads=""
rss=""
netlist_top=""
apart=0
free_registers=0
reference_only=0
libs=()
params=()
boxes=()
while [ $# -gt 0 ]; do
  case $1 in
    --apart)
      apart=1
      shift
      continue
      ;;
    --free-registers)
      free_registers=1
      shift
      continue
      ;;
    --reference-only)
      reference_only=1
      shift
      continue
      ;;
    --netlist-top) netlist_top=$2 ;;
    --param) read -r -a words <<< "$2" && params+=("${words[@]}") ;;
    --box) read -r -a words <<< "$2" && boxes+=("${words[@]}") ;;
    --work) work=$2 ;;
    --top) top=$2 ;;
    --files) filelist=$2 ;;
    --golden) golden=$2 ;;
    --netlist) netlist=$2 ;;
    --stages) stages=$2 ;;
    --ignore) ignored=$2 ;;
    --clock) clock=$2 ;;
    --reset) reset=$2 ;;
    --reset-cycles) reset_cycles=$2 ;;
    --wall) wall=$2 ;;
    --threads) threads=$2 ;;
    --rss) rss=$2 ;;
    --lib) libs+=("$2") ;;
    *)
      echo "equiv.sh: unknown option $1" >&2
      exit 1
      ;;
  esac
  shift 2 || { echo "equiv.sh: $1 needs a value" >&2; exit 1; }
done
for value in work top netlist clock reset reset_cycles wall threads rss; do
  [ -n "${!value}" ] || { echo "equiv.sh: no $value given" >&2; exit 1; }
done
[ ${#libs[@]} -gt 0 ] || { echo "equiv.sh: no library given" >&2; exit 1; }
[ -n "$netlist_top" ] || netlist_top=$top

fail() {
  echo "equiv: $*" >&2
  mkdir -p "$work"
  echo "FAIL $top${netlist_top:+ as $netlist_top}: $*" > "$work/verdict.txt"
  exit 1
}

[ -n "$filelist$golden" ] || { echo "equiv.sh: no file list or golden netlist given" >&2; exit 1; }

# INPUTS
for file in ${filelist:+"$filelist"} ${golden:+"$golden"} "$netlist" "${libs[@]}"; do
  [ -f "$file" ] || fail "missing $file"
done
if [ -n "$stages" ]; then
  [ -f "$stages/hints.lec" ] || fail "missing $stages/hints.lec"
fi
root=$(pwd -P)
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

# The checker refuses paths through symbolic links and inputs in its own folder,
# so the netlist and the stages are copied one folder below it.
cp "$(readlink -f "$netlist")" "$work/in/netlist.v" || fail "cannot copy $netlist"
hints=""
if [ -n "$stages" ]; then
  cp -r "$(readlink -f "$stages")" "$work/in/stages" || fail "cannot copy $stages"
  hints="hints: ['in/stages']"
fi
ignore_line=""
if [ -n "$ignored" ]; then
  ignore_line="ignored_cells: [$(echo "$ignored" | sed "s/[^ ][^ ]*/'&'/g; s/ \+/, /g")]"
fi

quoted=""
for lib in "${libs[@]}"; do
  quoted="$quoted${quoted:+, }'$(readlink -f "$lib")'"
done

# RESET
reset_lines=""
if [ "$reset" != none ]; then
  reset_lines="reset: {${reset%%=*}: ${reset#*=}}
reset_cycles: $reset_cycles"
fi

# NETLIST AGAINST NETLIST
# Layout keeps the registers and their names, so a routed netlist is compared with the
# netlist it came from register by register. Two syntheses of one design need not keep the same
# registers, and are compared after the reset with the registers free.
register_lines="registers: paired"
if [ $free_registers -eq 1 ]; then
  register_lines="mode: replace
$reset_lines"
fi
if [ -n "$golden" ]; then
  cp "$(readlink -f "$golden")" "$work/in/golden.v" || fail "cannot copy $golden"
  cat > "$work/job.yaml" << EOF
input_paths: ['in/golden.v', 'in/netlist.v']
verilog_design1_top: '$top'
verilog_design2_top: '$netlist_top'
liberty_files: [$quoted]
$register_lines
clock: ['$clock']
$ignore_line
threads: $threads
budget_wall_s: $wall
budget_rss_gb: $rss
report_json: report.json
log_file: eqcheck.log
EOF
fi

# REFERENCE
if [ -z "$golden" ]; then
sources=()
includes=()
while read -r line; do
  line=$(echo "${line%%//*}" | xargs)
  case "$line" in
    "" | "#"*) ;;
    +incdir+*) includes+=("-I" "$root/${line#+incdir+}") ;;
    -f*) fail "nested file lists are not read: $line" ;;
    *) sources+=("$root/$line") ;;
  esac
done < "$filelist"
lib_args=()
for lib in "${libs[@]}"; do
  lib_args+=("--lib" "$(readlink -f "$lib")")
done
for param in "${params[@]}"; do
  lib_args+=("-G" "$param")
done
for box in "${boxes[@]}"; do
  lib_args+=("--blackbox" "$box")
done
[ ${#boxes[@]} -eq 0 ] || lib_args+=("--boxes-by-parameters")
[ $apart -eq 0 ] || lib_args+=("--modules-apart")
gatesyn ref --top "$top" "${lib_args[@]}" --ignore-assertions --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" "${includes[@]}" "${sources[@]}" > "$work/ref.log" 2>&1 ||
  fail "reference not written, see $work/ref.log"
[ -s "$work/in/ref.v" ] && [ -f "$work/in/ref.v.boxes" ] || fail "reference files missing"

# Findings of kind x come from indexes that can pass the end of an array and from defaults that
# no arm reaches, which the job lets pass. Any other kind that can hide a difference stops the
# check until it is reviewed.
review=$(grep -c -E '^(stop|z|undriven|latch|full_case|parallel_case|init|async) ' \
  "$work/in/ref.findings")
[ "$review" -eq 0 ] || fail "$review reference findings need a review, see $work/in/ref.findings"
if [ $reference_only -eq 1 ]; then
  exit 0
fi
x_reads=$(grep -c -E '^x ' "$work/in/ref.findings")
x_line=""
[ "$x_reads" -eq 0 ] || x_line="golden_x: dont_care"

# JOB
# Registers without a reset may power up in any state, so the proof starts after a reset of
# a few cycles, long enough for the reset synchronizer.
cat > "$work/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$netlist_top'
liberty_files: [$quoted]
mode: replace
$x_line
coarse_cells: true
clock: ['$clock']
$reset_lines
$hints
$ignore_line
threads: $threads
budget_wall_s: $wall
budget_rss_gb: $rss
report_json: report.json
log_file: eqcheck.log
EOF
fi

# CHECK
start=$(date +%s)
(cd "$work" && eqcheck --config job.yaml > eqcheck.out 2>&1)
status=$?
seconds=$(($(date +%s) - start))
verdict=$(python3 -c 'import json,sys; print(json.load(open(sys.argv[1]))["verdict"])' \
  "$work/report.json" 2> /dev/null) || verdict="unreadable"
case $status in
  0) meaning="equivalent" ;;
  1) meaning="not equivalent" ;;
  2) meaning="no answer" ;;
  3) meaning="netlist refused" ;;
  4) meaning="job, library or reference refused" ;;
  *) meaning="checker could not run" ;;
esac
name=$top
if [ "$netlist_top" != "$top" ] || [ ${#params[@]} -gt 0 ]; then
  name="$netlist_top ($top${params[*]:+ ${params[*]}})"
fi
line="$name: $meaning (exit $status, report verdict $verdict) in $seconds s"
[ "${x_reads:-0}" -eq 0 ] || line="$line, golden_x dont_care for $x_reads x findings"
if [ $status -eq 0 ] && [ "$verdict" = EQUIVALENT ]; then
  echo "PASS $line" > "$work/verdict.txt"
  cat "$work/verdict.txt"
  exit 0
fi
echo "FAIL $line" > "$work/verdict.txt"
cat "$work/verdict.txt"
tail -20 "$work/eqcheck.out"
exit 1
