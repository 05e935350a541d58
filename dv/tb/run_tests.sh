#!/bin/sh
# usage: dv/tb/run_tests.sh [jobs], from the repository root after make -C dv/tb
jobs=${1:-2}
bin=${TB_BIN:-build/top}
list=$bin/test_list.txt
logs=$bin/logs
results=$bin/results.txt
mkdir -p "$logs"

{
  for t in $($bin/cvt_tb list | awk '$1 !~ /^random/ {print $1}'); do echo "cvt_tb $t 1"; done
  for seed in $(seq 0 39); do echo "cvt_tb random $seed"; done
  for seed in $(seq 21 28); do echo "cvt_tb random_long $seed"; done
  for t in perm_faults review_noad_merge straddle_fault noncanonical_bare reset_traffic; do
    echo "cvt_tb_noad $t 1"
  done
  for seed in $(seq 31 42); do echo "cvt_tb_noad random $seed"; done
  echo "cvt_tb_asid8 asid_width_ports 1"
  for t in sv48_context noncanonical_bare perm_faults; do echo "cvt_tb_nosv48 $t 1"; done
  for seed in $(seq 51 54); do echo "cvt_tb_nosv48 random $seed"; done
  for t in napot_reserved perm_faults; do echo "cvt_tb_nonapot $t 1"; done
  for seed in $(seq 61 64); do echo "cvt_tb_nonapot random $seed"; done
  for t in sv48_context napot_reserved perm_faults noncanonical_bare straddle_fault review_noad_merge; do
    echo "cvt_tb_minimal $t 1"
  done
  for seed in $(seq 71 74); do echo "cvt_tb_minimal random $seed"; done
  for f in dv/tests/cases/*.case build/spike/cases/*.case; do
    [ -f "$f" ] && echo "cvt_tb --replay $f"
  done
} > "$list"

# each line runs one test and prints one PASS or FAIL line
xargs -P "$jobs" -L 1 sh -c '
  log="$0/$(echo "$1 $2 $3" | tr " /." "___").log"
  if [ "$2" = "--replay" ]; then set -- "$1" --replay "$3"; else set -- "$1" "$2" --seed "$3"; fi
  timeout 300 "'"$bin"'/$1" "$2" "$3" "$4" > "$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ]; then echo "PASS $*"; else echo "FAIL $* (exit $rc, $log)"; fi
' "$logs" < "$list" > "$results"

sort "$results"
passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
