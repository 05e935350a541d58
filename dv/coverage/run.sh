#!/bin/sh
# usage: dv/coverage/run.sh COV_DIR [jobs], from the repository root after the coverage builds
dir=$1
jobs=${2:-2}
spike=${SPIKE_OUT:-build/spike}
logs=$dir/logs
data=$dir/data
runs=$dir/runs.txt
results=$dir/results.txt

rm -rf "$logs" "$data" "$dir/merged.dat" "$dir/annotated"
mkdir -p "$logs" "$data"

lsu_tests=$("$dir/lsu_tb/lsu_tb" list | awk '$1 !~ /^random/ {print $1}')
[ -n "$lsu_tests" ] || { echo "coverage: the load-store unit testbench lists no test"; exit 1; }

# top-level tests as dv/tb/run_tests.sh lists them, then the unit testbenches on their own seeds
{
  for t in $("$dir/top_ad/cvt_tb" list | awk '$1 !~ /^random/ {print $1}'); do
    echo "top_$t top_ad/cvt_tb $t --seed 1"
  done
  for seed in 0 1 2 3 4 5 6 7 8 9 10 11; do echo "top_random_$seed top_ad/cvt_tb random --seed $seed"; done
  for seed in 21 22 23; do echo "top_random_long_$seed top_ad/cvt_tb random_long --seed $seed"; done
  for t in perm_faults review_noad_merge straddle_fault noncanonical_bare reset_traffic; do
    echo "noad_$t top_noad/cvt_tb_noad $t --seed 1"
  done
  for seed in 31 32 33 34; do echo "noad_random_$seed top_noad/cvt_tb_noad random --seed $seed"; done
  for t in sv48_context noncanonical_bare perm_faults; do echo "nosv48_$t top_nosv48/cvt_tb $t --seed 1"; done
  for seed in 51 52; do echo "nosv48_random_$seed top_nosv48/cvt_tb random --seed $seed"; done
  for t in napot_reserved perm_faults; do echo "nonapot_$t top_nonapot/cvt_tb $t --seed 1"; done
  for seed in 61 62; do echo "nonapot_random_$seed top_nonapot/cvt_tb random --seed $seed"; done
  for t in sv48_context napot_reserved perm_faults noncanonical_bare straddle_fault review_noad_merge; do
    echo "minimal_$t top_minimal/cvt_tb $t --seed 1"
  done
  for seed in 71 72; do echo "minimal_random_$seed top_minimal/cvt_tb random --seed $seed"; done
  for f in dv/tests/cases/*.case "$spike"/cases/*.case; do
    [ -f "$f" ] && echo "replay_$(basename "$f" .case) top_ad/cvt_tb --replay $f"
  done
  for b in default hwad0; do echo "fault_$b fault_$b/Vtb_fault_unit +seeds=6"; done
  for b in default hwad0; do
    for seed in 1 2 3 4; do echo "trk_${b}_$seed trk_$b/Vtb_miss_tracker +seed=$seed"; done
  done
  echo "stlb_1 stlb_default/Vtb_stlb +seed=1"
  for b in default no_sv48 no_napot no_hw_ad; do echo "walker_${b}_1 walker_$b/Vcvt_page_walker_tb +seed=1"; done

  # load-store unit: directed tests, random seeds, then the unit testbenches
  for t in $lsu_tests; do echo "lsu_$t lsu_tb/lsu_tb $t --seed 1"; done
  for seed in 2 3; do echo "lsu_fault_pmp.$seed lsu_tb/lsu_tb fault_pmp --seed $seed"; done
  for t in random random_faults random_eager random_kill; do echo "lsu_$t.1 lsu_tb/lsu_tb $t --seed 1"; done
  for t in random_reset random_long; do
    for seed in 1 2; do echo "lsu_$t.$seed lsu_tb/lsu_tb $t --seed $seed"; done
  done
  for u in agu load queue issue store operand; do
    for seed in 1 2 3 4; do echo "${u}_$seed lsu_$u/Vtb_lsu_$u +seed=$seed"; done
  done
  echo "agu_11 lsu_agu/Vtb_lsu_agu +seed=11 +ready=100 +fetch=100"
  echo "agu_12 lsu_agu/Vtb_lsu_agu +seed=12 +ready=15 +fetch=30"
} > "$runs"

# one line a run, each writing its counts under data/NAME
xargs -P "$jobs" -L 1 sh -c '
  name=$1 bin=$2; shift 2
  out=$0/data/$name
  mkdir -p "$out"
  case $name in
    top_*|noad_*|nosv48_*|nonapot_*|minimal_*|replay_*|lsu_*) CVT_COV_DIR=$out timeout 300 "$0/$bin" "$@" > "$0/logs/$name.log" 2>&1 ;;
    walker_*) timeout 300 "$0/$bin" "$@" +coverage="$out/walker" > "$0/logs/$name.log" 2>&1 ;;
    *) timeout 300 "$0/$bin" "$@" +verilator+coverage+file+"$out/cov.dat" > "$0/logs/$name.log" 2>&1 ;;
  esac
  rc=$?
  files=$(ls "$out" | wc -l)
  if [ $rc -eq 0 ]; then status=PASS; else status="FAIL (exit $rc)"; fi

  # the load-store unit testbenches report some failed checks on a FAIL line alone
  case $name in
    lsu_*|agu_*|load_*|queue_*|issue_*|store_*|operand_*)
      [ $rc -ne 0 ] || grep -q "^PASS" "$0/logs/$name.log" || status="FAIL (no PASS line)" ;;
  esac

  # a known failure of the block testbench still counts, as in its own test run
  case $name in
    lsu_*) [ "$status" = PASS ] || ! awk -v t="${name#lsu_}" \
      '"'"'BEGIN {b = t; sub(/\.[0-9]+$/, "", b)} $1 == t || $1 == b {n++} END {exit !n}'"'"' \
      dv/lsu_tb/known_failures.txt || status="KNOWN ${status#FAIL }" ;;
  esac

  echo "$name $status, $files coverage files"
' "$dir" < "$runs" > "$results"

sort "$results"
ran=$(grep -c . "$results")
failed=$(grep -c FAIL "$results")
empty=$(grep -c ' 0 coverage files' "$results")
echo "coverage runs: $ran ran, $failed failed, $empty wrote no coverage"

set -- $(find "$data" -name '*.dat')
[ $# -gt 0 ] || { echo "coverage: no coverage data written"; exit 1; }
verilator_coverage --write "$dir/merged.dat" "$@" > "$dir/merge.log" 2>&1 \
  || { tail -n 20 "$dir/merge.log"; exit 1; }
verilator_coverage --annotate "$dir/annotated" --annotate-min 1 "$dir/merged.dat" > /dev/null 2>&1

# a run that failed or wrote nothing leaves its coverage unknown
if [ "$failed" -ne 0 ] || [ "$empty" -ne 0 ]; then
  echo "coverage: $failed runs failed and $empty wrote no coverage"
  exit 1
fi
