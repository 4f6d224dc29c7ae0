#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

out=${COVERAGE_OUT:-build/coverage}
jobs=${JOBS:-$(nproc)}
minimum=${COVERAGE_MIN:-90}
lists=(dv/tests.list dv/tests_word.list dv/tests_options.list)
known_file=dv/known_failures.txt

for tool in verilator verilator_coverage python3 timeout make; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool" >&2; exit 1; }
done
rm -rf "$out/data" "$out/failed" "$out/logs" "$out/trace" "$out/annotated" "$out/stamp" "$out"/obj_*
mkdir -p "$out/data" "$out/failed" "$out/logs" "$out/trace" "$out/annotated"
grep -hv '^\s*#' "${lists[@]}" | grep -v '^\s*$' >"$out/tests.txt"
awk '$3 != "tb_top" { print "not a top-level test: " $0; bad = 1 } END { exit bad }' "$out/tests.txt"
awk '{ print $1 }' "$out/tests.txt" | sort | uniq -d | grep . && { echo "test names repeat" >&2; exit 1; }

# known failures of the coverage build
[ -f "$known_file" ] || { echo "no $known_file" >&2; exit 1; }
known=$(awk '/^[[:space:]]*(#|$)/ { next }
  NF < 3 || $2 !~ /^(simulator|coverage|both)$/ { print FILENAME ":" FNR ": expected name, where and reason" > "/dev/stderr"; bad = 1 }
  $2 != "simulator" { printf " %s", $1 }
  END { exit bad }' "$known_file")
for name in $known; do
  awk -v name="$name" '$1 == name { found = 1 } END { exit !found }' "$out/tests.txt" ||
    { echo "$known_file: $name is in no coverage test list" >&2; exit 1; }
done
known=" $known "

# a build is named by its file list, dv/top_no_trim.f is no_trim
build_name() {
  local name
  name=$(basename "$1" .f)
  name=${name#top}
  echo "${name#_}" | sed 's/^$/default/'
}
# run order, the longest tests first
awk '{ rank = 3
        if ($0 ~ /TEST=random/) rank = 2
        if ($0 ~ /TEST=word_option/) rank = 1
        if ($0 ~ /TEST=word_random/) rank = 0
        print rank "\t" $0 }' "$out/tests.txt" | sort -s -k1,1n | cut -f2- >"$out/order.txt"
flists=$(awk '{ print $2 }' "$out/tests.txt" | sort -u)
names=$(for flist in $flists; do build_name "$flist"; done)
first=$(build_name "$(awk 'NR == 1 { print $2 }' "$out/order.txt")")

run_test() {
  local name=$1 flist=$2 seed=$4
  shift 4
  local extra=()
  for arg in "$@"; do
    if [ "$arg" = "random-init" ]; then
      extra+=(+verilator+rand+reset+2)
    else
      extra+=("$arg")
    fi
  done
  local build log=$out/logs/$name.log begin=$SECONDS data result
  build=$(build_name "$flist")
  data=$out/data/$build/reset
  [[ " $* " == *" random-init "* ]] && data=$out/data/$build/random
  mkdir -p "$data" "$out/trace/$build"
  if timeout "${TEST_TIMEOUT:-1800}" "$out/obj_$build/Vtb_top" "${extra[@]}" \
      +verilator+seed+"$seed" +verilator+coverage+file+"$data/$name.dat" \
      +WORD_TRACE_DIR="$out/trace/$build" >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
    result=PASS
  else
    result=FAIL
    # only passing tests count toward coverage
    [ ! -f "$data/$name.dat" ] || mv "$data/$name.dat" "$out/failed/"
  fi
  if [[ "$known" == *" $name "* ]]; then
    if [ "$result" = FAIL ]; then
      result=KNOWN
    else
      result="UNEXPECTED PASS"
    fi
  fi
  local line="$result $name $build $((SECONDS - begin)) s"
  [ "$result" = PASS ] || line+=" ($log)"
  echo "$line"
}
{
  echo "out=$out"
  echo "known='$known'"
  declare -f build_name run_test
} >"$out/run_test.sh"

# One make file verilates, compiles and runs everything under one job limit. The build of the
# longest tests takes -O1. The other builds run short tests only and take -Og, which compiles in
# 40% less time than -O1 and runs 40% slower. Code that runs once is left unoptimized. The runtime
# library is the same in every build, so it is compiled once and copied into the others.
runtime="verilated.o verilated_cov.o verilated_covergroup.o verilated_timing.o verilated_threads.o"
epoch=$(date +%s)
mkdir -p "$out/stamp"
{
  echo "SHELL := /bin/bash"
  echo "out := $out"
  echo "stamp := $out/stamp"
  echo "options = OPT_FAST=\$(if \$(filter $first,\$(1)),-O1,-Og) OPT_GLOBAL=-O1 OPT_SLOW=-O0"
  echo "submake = +\$(MAKE) -C \$(out)/obj_\$(1) -f Vtb_top.mk \$(options) \$(2) >>\$(out)/logs/build_\$(1).log 2>&1"
  echo "tests := $(awk '{ printf " test_%s", $1 }' "$out/order.txt")"
  echo ".PHONY: all first \$(tests)"
  echo "all: \$(tests)"
  echo "first: \$(stamp)/$first $(for name in $names; do [ "$name" = "$first" ] || printf ' $(stamp)/verilate_%s' "$name"; done)"
  echo
  echo "\$(stamp)/runtime: \$(stamp)/verilate_$first"
  echo "	\$(call submake,$first,$runtime)"
  echo "	touch \$@"
  for flist in $flists; do
    name=$(build_name "$flist")
    echo "\$(stamp)/verilate_$name:"
    echo "	verilator --cc --exe --main --timing --assert -Wno-fatal --coverage-line --coverage-user \\"
    echo "	  --coverage-per-instance -f $flist --top-module tb_top -Mdir \$(out)/obj_$name \\"
    echo "	  >\$(out)/logs/build_$name.log 2>&1"
    echo "	touch \$@"
    echo "\$(stamp)/model_$name: \$(stamp)/verilate_$name"
    echo "	\$(call submake,$name,Vtb_top__ALL.a)"
    echo "	touch \$@"
    echo "\$(stamp)/$name: \$(stamp)/runtime \$(stamp)/model_$name"
    [ "$name" = "$first" ] ||
      echo "	for file in $runtime; do cp \$(out)/obj_$first/\$\$file \$(out)/obj_$name/; done"
    echo "	\$(call submake,$name,)"
    echo "	@echo \"built $name at \$\$((\$\$(date +%s) - $epoch)) s\""
    echo "	touch \$@"
  done
  echo
  while read -r name flist rest; do
    echo "test_$name: \$(stamp)/$(build_name "$flist")"
    echo "	@source \$(out)/run_test.sh && run_test $name $flist $rest"
  done <"$out/order.txt"
} >"$out/run.mk"

# The build of the longest test goes first, so that test starts early. The other builds compile
# beside the tests.
start=$SECONDS
{ make -s --no-print-directory -j "$jobs" -f "$out/run.mk" first &&
  make -s --no-print-directory -j "$jobs" -f "$out/run.mk" all; } | tee "$out/summary.txt" ||
  { echo "build failed, see $out/logs/build_*.log" >&2; exit 1; }
total_time=$((SECONDS - start))
{
  grep '^built' "$out/summary.txt"
  awk '$1 != "built" { for (i = 1; i < NF; i++) if ($(i + 1) == "s") sum += $i }
    END { print "tests " sum " s added up" }' "$out/summary.txt"
  echo "builds and tests ${total_time} s on $jobs jobs"
} | tee "$out/times.txt"
pass=$(grep -c '^PASS' "$out/summary.txt" || true)
fail=$(grep -cE '^(FAIL|UNEXPECTED PASS)' "$out/summary.txt" || true)
known_count=$(grep -c '^KNOWN' "$out/summary.txt" || true)
[ "$known_count" -eq 0 ] || echo "$known_count known failures, not counted (see $known_file)"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ] || exit 1

# Merge each build, then report every build and the merged figure. The tests from a random start
# state are merged apart too, because their first evaluation before the reset can reach points
# that the design cannot.
reports=()
for name in $names; do
  verilator_coverage --write "$out/$name.dat" "$out/data/$name"/*/*.dat
  verilator_coverage --write "$out/${name}_reset.dat" "$out/data/$name"/reset/*.dat
  verilator_coverage --annotate "$out/annotated/$name" --annotate-min 1 "$out/$name.dat" >/dev/null
  reports+=("$name=$out/$name.dat,$out/${name}_reset.dat")
done
python3 dv/coverage/report.py --exclusions dv/coverage/exclusions.txt --minimum "$minimum" \
  --report "$out/report.txt" --uncovered "$out/uncovered.txt" "${reports[@]}"
[ -s "$out/report.txt" ] || { echo "no coverage report" >&2; exit 1; }
