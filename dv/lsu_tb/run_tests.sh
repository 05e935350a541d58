#!/bin/sh
# usage: dv/lsu_tb/run_tests.sh [jobs], from the repository root after make -C dv/lsu_tb
jobs=${1:-2}
bin=${LSU_TB_BIN:-build/lsu_tb}
known=dv/lsu_tb/known_failures.txt
list=$bin/test_list.txt
logs=$bin/logs
results=$bin/results.txt
mkdir -p "$logs"

for b in "$bin/lsu_tb" "$bin/model_check"; do
  if [ ! -x "$b" ]; then echo "FAIL $b is missing"; exit 1; fi
done
if [ ! -f "$known" ]; then echo "FAIL $known is missing"; exit 1; fi

# LSU_TB_SEEDS caps the seeds of each random test, and LSU_TB_SKIP names tests left out
cap=${LSU_TB_SEEDS:-0}
seeds() {
  if [ "$cap" -gt 0 ] && [ "$cap" -lt "$1" ]; then seq 1 "$cap"; else seq 1 "$1"; fi
}

# test ids: a directed test by name, a random one by name and seed
{
  echo "model_check model_check 1"
  names=$("$bin/lsu_tb" list | awk '$1 !~ /^random/ {print $1}')
  [ -n "$names" ] || { echo "FAIL the testbench lists no test" >&2; exit 1; }
  for t in $names; do echo "$t $t 1"; done
  # the random hazards of fault_pmp can kill its second-part cases on one seed
  for seed in 2 3; do echo "fault_pmp.$seed fault_pmp $seed"; done
  for seed in $(seeds 40); do echo "random.$seed random $seed"; done
  for seed in $(seeds 40); do echo "random_faults.$seed random_faults $seed"; done
  for seed in $(seeds 24); do echo "random_eager.$seed random_eager $seed"; done
  for seed in $(seeds 40); do echo "random_kill.$seed random_kill $seed"; done
  for seed in $(seeds 24); do echo "random_reset.$seed random_reset $seed"; done
  for seed in $(seeds 8); do echo "random_long.$seed random_long $seed"; done
} > "$list" || exit 1
if [ -n "${LSU_TB_SKIP:-}" ]; then
  awk -v skip=" $LSU_TB_SKIP " 'index(skip, " " $2 " ") == 0' "$list" > "$list.kept" || exit 1
  mv "$list.kept" "$list"
fi

# each line runs one test and prints one PASS or FAIL line
export LSU_BIN="$bin" LSU_LOGS="$logs"
xargs -P "$jobs" -L 1 sh -c '
  log="$LSU_LOGS/$0.log"
  if [ "$1" = model_check ]; then
    timeout 300 "$LSU_BIN/model_check" > "$log" 2>&1
  else
    timeout 300 "$LSU_BIN/lsu_tb" "$1" --seed "$2" > "$log" 2>&1
  fi
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS" "$log"; then echo "PASS $0"; else echo "FAIL $0 (exit $rc, $log)"; fi
' < "$list" > "$results"

# known failures do not fail the run, and a listed test that passes is reported. A random
# test listed without a seed stands for every seed.
failed=0
passed=0
listed=0
while read -r verdict id rest; do
  reason=$(awk -v t="$id" 'BEGIN {n = t; sub(/\.[0-9]+$/, "", n)} $1 == t || $1 == n {$1 = ""; sub(/^ /, ""); print; exit}' "$known")
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then echo "PASS $id (listed as a known failure, now passes: $reason)"; else echo "PASS $id"; fi
  elif [ -n "$reason" ]; then
    listed=$((listed + 1))
    echo "KNOWN $id $rest: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL $id $rest"
  fi
done <<EOT
$(sort -k2 "$results")
EOT
# cover points over every run
cat "$logs"/*.log | awk '$1 == "cover" {n[$2] += $3} END {for (p in n) printf "cover %s %d\n", p, n[p]}' | sort > "$bin/cover.txt"
missed=$(awk '$3 == 0 {printf " %s", $2}' "$bin/cover.txt")
echo "cover points: $(grep -c . "$bin/cover.txt") counted, not reached:${missed:- none}"
echo "$passed passed, $listed known failures, $failed failed"
[ "$failed" -eq 0 ] && [ $((passed + listed)) -gt 0 ]
