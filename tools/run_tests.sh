#!/usr/bin/env bash
# Runs the simulations listed in the test lists given as arguments with the simulator and prints one
# closing line "N passed, N failed". A list line is:
#   name  filelist  top  seed  [+plusarg ...] [random-init | random-init:MODULE]
# A test passes only when the simulator exits 0 and the log holds "TEST PASSED". A test that
# dv/known_failures.txt lists for the simulator is printed as KNOWN and not counted.
set -u
filter=${FILTER:-}
jobs=${JOBS:-$(nproc)}
out=${TEST_OUT:-build/test}
known_file=${KNOWN_FAILURES:-dv/known_failures.txt}
mkdir -p "$out/trace"

# known failures of the simulator: name, where it fails (simulator, coverage or both), reason
[ -f "$known_file" ] || { echo "no $known_file" >&2; exit 1; }
known=$(awk '/^[[:space:]]*(#|$)/ { next }
  NF < 3 || $2 !~ /^(simulator|coverage|both)$/ { print FILENAME ":" FNR ": expected name, where and reason" > "/dev/stderr"; bad = 1 }
  $2 != "coverage" { printf " %s", $1 }
  END { exit bad }' "$known_file") || exit 1
known="$known "

run_one() {
  local name=$1 flist=$2 top=$3 seed=$4
  shift 4
  local extra=()
  for arg in "$@"; do
    if [ "$arg" = "random-init" ]; then
      extra+=(--two-state=random:"$seed" --two-state-module mpc_top)
    elif [[ "$arg" == random-init:* ]]; then
      extra+=(--two-state=random:"$seed" --two-state-module "${arg#random-init:}")
    else
      extra+=("$arg")
    fi
  done
  local log="$out/$name.log" result
  if timeout "${TEST_TIMEOUT:-900}" poppy sim -f "$flist" --top "$top" --seed "$seed" \
      "${extra[@]}" +WORD_TRACE_DIR="$out/trace" >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
    result=PASS
  else
    result=FAIL
  fi

  # a listed test that passes fails the run, which keeps the list true
  if [[ "$known" == *" $name "* ]]; then
    if [ "$result" = FAIL ]; then
      echo "KNOWN $name ($log)"
    else
      echo "UNEXPECTED PASS $name ($log)"
    fi
  elif [ "$result" = PASS ]; then
    echo "PASS $name"
  else
    echo "FAIL $name ($log)"
  fi
}
export -f run_one
export out known

cat "$@" | grep -v '^\s*#' | grep -v '^\s*$' | { if [ -n "$filter" ]; then grep -E "$filter"; else cat; fi; } |
  xargs -r -P "$jobs" -L 1 bash -c 'run_one "$@"' _ | tee "$out/summary.txt"

pass=$(grep -c '^PASS' "$out/summary.txt")
fail=$(grep -cE '^(FAIL|UNEXPECTED PASS)' "$out/summary.txt")
known_count=$(grep -c '^KNOWN' "$out/summary.txt")
[ "$known_count" -eq 0 ] || echo "$known_count known failures, not counted (see $known_file)"
echo "$pass passed, $fail failed"
[ "$fail" -eq 0 ] && [ $((pass + known_count)) -gt 0 ]
