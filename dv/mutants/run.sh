#!/usr/bin/env bash
set -euo pipefail

table=dv/mutants/mutants.tsv
out=build/mutants
timeout_s=300
proof_timeout_s=900
root=$PWD
tests=""
job_count=$(nproc)
make_cmd=${MAKE:-make}

while [ $# -gt 0 ]; do
  case "$1" in
    --table) table=$2; shift 2 ;;
    --out) out=$2; shift 2 ;;
    --timeout) timeout_s=$2; shift 2 ;;
    --tests) tests=$2; shift 2 ;;
    --jobs) job_count=$2; shift 2 ;;
    *) break ;;
  esac
done
ids=" $* "

mkdir -p "$out"
results="$out/results.tsv"
printf 'id\ttest\tresult\n' > "$results"

# plant one mutant in a fresh copy of the sources, so tests with fixed rtl/ paths see it
plant() {
  local dir=$1 file=$2 line=$3 old=$4 new=$5
  rm -rf "$dir"
  mkdir -p "$dir/tree"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$dir/tree"
  OLD="$old" NEW="$new" LINE="$line" python3 - "$dir/tree/$file" <<'PY'
import os, sys
path = sys.argv[1]
old, new, line = os.environ["OLD"], os.environ["NEW"], int(os.environ["LINE"])
lines = open(path).read().split("\n")
code = [text.split("//", 1)[0].strip() for text in lines]
hits = [n for n, text in enumerate(code) if text == old]
if not hits:
    sys.exit(3)
# the recorded line, or the nearest copy of its text once the file has moved on
index = min(hits, key=lambda n: abs(n - (line - 1)))
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
PY
}

# build, run and judge one row, leaving its result in its own folder
run_row() {
  local id=$1 file=$2 line=$3 operator=$4 old=$5 new=$6 test=$7 waiver=$8
  local dir="$out/$id" status=0 result top list
  plant "$dir" "$file" "$line" "$old" "$new" || status=$?
  # the load-store unit is its own block, so its files build under its own top
  if grep -qx "$file" rtl/cvt_lsu.f; then
    top=cvt_lsu_top; list=rtl/cvt_lsu.f
  else
    top=cvt_top; list=rtl/cvt.f
  fi
  if [ $status -eq 3 ]; then
    result=gone
  elif ! "$make_cmd" --no-print-directory -s "test-check-$test" > /dev/null 2>&1; then
    result=no-test
  elif [ $status -ne 0 ]; then
    result=error
  elif ! (cd "$dir/tree" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style \
         --top-module "$top" -f "$list") > "$dir/build.log" 2>&1 \
       || ! "$make_cmd" -C "$dir/tree" --no-print-directory -s "test-build-$test" >> "$dir/build.log" 2>&1; then
    result=no-build
  else
    # a wall-clock time-out is no kill, a failing test or its cycle watchdog is
    status=0
    timeout -k 10 "$timeout_s" "$make_cmd" -C "$dir/tree" --no-print-directory -s "test-$test" \
      > "$dir/run.log" 2>&1 || status=$?
    if [ $status -eq 0 ]; then
      if [[ "$waiver" == equivalent* ]]; then
        # a survivor that the table calls equivalent must be proved so against the pristine rtl/
        cp -r rtl "$dir/gold"
        if (cd "$dir" && timeout "$proof_timeout_s" eqy -j "$job_count" -f "$root/dv/mutants/equiv/$id.eqy") \
             > "$dir/proof.log" 2>&1; then
          result=equivalent
        else
          result=survived
        fi
      elif [ -n "$waiver" ]; then result=waived; else result=survived; fi
    elif [ $status -eq 124 ]; then
      result=timeout
    else
      result=killed
    fi
  fi
  echo "$result" > "$dir/result"
  printf '%-4s %-14s %-9s %s:%s %s\n' "$id" "$test" "$result" "$file" "$line" "$operator"
}

# rows run side by side, at most $job_count at once
ids_run=(); tests_run=(); files_run=()
while IFS=$'\t' read -r -u 3 id file line kind operator old new test waiver; do
  case "$id" in ''|'#'*|id) continue ;; esac
  if [ "$ids" != "  " ] && [[ "$ids" != *" $id "* ]]; then continue; fi
  if [ -n "$tests" ] && [[ " $tests " != *" $test "* ]]; then continue; fi
  while [ "$(jobs -rp | wc -l)" -ge "$job_count" ]; do wait -n || true; done
  rm -f "$out/$id/result"
  run_row "$id" "$file" "$line" "$operator" "$old" "$new" "$test" "$waiver" &
  ids_run+=("$id"); tests_run+=("$test"); files_run+=("$file")
done 3< "$table"
wait || true

killed=0; survived=0; waived=0; equivalent=0; timed_out=0; no_build=0; gone=0; no_test=0
declare -A block_waived=()
for n in "${!ids_run[@]}"; do
  id=${ids_run[$n]}
  result=$(cat "$out/$id/result" 2> /dev/null || echo error)
  case "$result" in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    waived)
      waived=$((waived + 1))
      block=vtlb; if grep -qx "${files_run[$n]}" rtl/cvt_lsu.f; then block=lsu; fi
      block_waived[$block]=$((${block_waived[$block]:-0} + 1)) ;;
    equivalent) equivalent=$((equivalent + 1)) ;;
    timeout) timed_out=$((timed_out + 1)) ;;
    no-build) no_build=$((no_build + 1)) ;;
    gone) gone=$((gone + 1)) ;;
    no-test) no_test=$((no_test + 1)) ;;
    *) echo "mutants: could not plant or run $id"; exit 1 ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "${tests_run[$n]}" "$result" >> "$results"
done

echo "mutants: $killed killed, $equivalent proved equivalent, $survived survived, $waived waived," \
  "$timed_out timed out," \
  "$no_build did not build, $gone lines gone, $no_test without a test command"
failed=$((survived + timed_out + no_build + gone + no_test))
echo "mutants: $((killed + equivalent + waived)) passed, $failed failed"
# at most two mutants of each block's draw may be waived
for block in "${!block_waived[@]}"; do
  if [ "${block_waived[$block]}" -gt 2 ]; then
    echo "mutants: ${block_waived[$block]} waived in $block, more than two"; failed=$((failed + 1))
  fi
done
[ $failed -eq 0 ]
