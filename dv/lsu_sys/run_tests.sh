#!/bin/sh
# usage: dv/lsu_sys/run_tests.sh [jobs], from the repository root after make -C dv/lsu_sys
jobs=${1:-2}
bin=${LSU_SYS_BIN:-build/lsu_sys}
known=dv/lsu_sys/known_failures.txt
logs=$bin/logs
list=$bin/test_list.txt
results=$bin/results.txt
mkdir -p "$logs"

if ! "$bin/lsu_sys" list > "$bin/names.txt"; then
  echo "FAIL lsu_sys list (the testbench does not run)"
  exit 1
fi
{
  awk '$1 !~ /^(random|reset_in_traffic|same_lines)/ {print $1, 1}' "$bin/names.txt"
  for seed in $(seq 1 40); do echo "random $seed"; done
  for seed in $(seq 41 60); do echo "random_pressure $seed"; done
  for seed in $(seq 61 68); do echo "reset_in_traffic $seed"; done
  for seed in $(seq 71 74); do echo "same_lines $seed"; done
  for f in dv/tests/cases/*.lcase; do
    [ -f "$f" ] && echo "--replay $f"
  done
} > "$list"

# each line runs one test and prints one PASS or FAIL line
xargs -P "$jobs" -L 1 sh -c '
  log="$0/$(echo "$1_$2" | sed "s/^--//" | tr "/." "__").log"
  if [ "$1" = "--replay" ]; then
    timeout 600 "'"$bin"'/lsu_sys" --replay "$2" > "$log" 2>&1
  else
    timeout 600 "'"$bin"'/lsu_sys" "$1" --seed "$2" > "$log" 2>&1
  fi
  rc=$?
  if [ $rc -eq 0 ]; then echo "PASS $1 $2"; else echo "FAIL $1 $2 (exit $rc, $log)"; fi
' "$logs" < "$list" > "$results"

sort -k2,2 -k3,3n "$results"
grep -h '^target \|^figure ' "$logs"/*.log | sort

# a test listed with a reason in the known failures is reported, not counted
passed=0
failed=0
known_count=0
while read -r verdict name seed rest; do
  if [ "$verdict" = PASS ]; then
    passed=$((passed + 1))
    if grep -q "^$name " "$known" 2>/dev/null; then
      echo "listed as a known failure but passes: $name $seed"
    fi
  elif grep -q "^$name " "$known" 2>/dev/null; then
    known_count=$((known_count + 1))
    echo "known issue: $name $seed: $(grep "^$name " "$known" | head -n 1 | cut -d' ' -f2-)"
  else
    failed=$((failed + 1))
  fi
done < "$results"
total=$(wc -l < "$list")
if [ $((passed + failed + known_count)) -ne "$total" ]; then
  echo "FAIL run: $total tests listed, $((passed + failed + known_count)) reported"
  failed=$((failed + 1))
fi
echo "lsu_sys: $passed passed, $failed failed, $known_count known issues"
[ "$failed" -eq 0 ]
