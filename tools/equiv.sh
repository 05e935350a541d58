#!/bin/sh
# usage: tools/equiv.sh WORK NETLIST STAGES FILES.f TOP CLOCK LIB...
set -eu

work=$1
netlist=$2
stages=$3
files=$4
top=$5
clock=$6
shift 6

for path in "$netlist" "$stages" "$files"; do
  [ -e "$path" ] || { echo "equivalence: $path is missing"; exit 1; }
done

# eqcheck takes no input through a symbolic link or in its own folder
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)
cp "$netlist" "$work/in/net.v"
cp -al "$stages" "$work/in/stages" 2>/dev/null || cp -r "$stages" "$work/in/stages"

lib_args=""
lib_list=""
for lib in "$@"; do
  lib_args="$lib_args --lib $lib"
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

gatesyn ref --top "$top" $lib_args --ignore-assertions -o "$work/in/ref.v" \
  --findings "$work/findings.txt" -f "$files" > "$work/ref.log" 2>&1 \
  || { tail -n 20 "$work/ref.log"; echo "equivalence: the reference was not written"; exit 1; }

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['$clock']
hints: ['in/stages']
threads: ${EQ_THREADS:-2}
budget_wall_s: ${EQ_BUDGET_S:-3600}
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# only exit 0 is a proof; 1 is a difference, 2 no answer within the budget
status=0
(cd "$work" && eqcheck --config job.yaml > run.log 2>&1) || status=$?
grep -v 'search is at work' "$work/run.log" | grep 'Verdict:' | sed 's/.*Verdict: /verdict: /' || true
if [ "$status" -ne 0 ]; then
  tail -n 20 "$work/run.log"
  echo "equivalence: $netlist failed (exit $status)"
  exit 1
fi
