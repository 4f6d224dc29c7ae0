#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

out=build/coverage
jobs=${JOBS:-$(nproc)}
minimum=${COVERAGE_MIN:-90}
lists=(dv/tests.list dv/tests_word.list)

for tool in verilator verilator_coverage python3 timeout; do
  command -v "$tool" >/dev/null || { echo "missing tool: $tool" >&2; exit 1; }
done
rm -rf "$out/data" "$out/logs" "$out/trace" "$out/annotated"
mkdir -p "$out/data" "$out/logs" "$out/trace"
grep -hv '^\s*#' "${lists[@]}" | grep -v '^\s*$' >"$out/tests.txt"

# one build per file list
start=$SECONDS
pids=()
for flist in $(awk '{print $2}' "$out/tests.txt" | sort -u); do
  name=$(basename "$flist" .f)
  verilator --binary --timing --assert -Wno-fatal --coverage-line --coverage-user \
    -f "$flist" --top-module tb_top -j 2 -Mdir "$out/obj_$name" >"$out/logs/build_$name.log" 2>&1 &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid" || { echo "build failed, see $out/logs/build_*.log" >&2; exit 1; }
done
build_time=$((SECONDS - start))

# run every test line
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
  local log=$out/logs/$name.log
  if timeout "${TEST_TIMEOUT:-1800}" "$out/obj_$(basename "$flist" .f)/Vtb_top" "${extra[@]}" \
      +verilator+seed+"$seed" +verilator+coverage+file+"$out/data/$name.dat" \
      +WORD_TRACE_DIR="$out/trace" >"$log" 2>&1 && grep -q "TEST PASSED" "$log"; then
    echo "PASS $name"
  else
    echo "FAIL $name ($log)"
  fi
}
export -f run_test
export out

start=$SECONDS
xargs -P "$jobs" -L 1 bash -c 'run_test "$@"' _ <"$out/tests.txt" | tee "$out/summary.txt"
run_time=$((SECONDS - start))
pass=$(grep -c '^PASS' "$out/summary.txt" || true)
# a test listed in known_failures.txt (listed in the README's known issues) is reported and does
# not fail the run; any other failure does
known=$(grep -v '^\s*#' dv/coverage/known_failures.txt | awk 'NF {print $1}')
fail=0
while read -r word name rest; do
  [ "$word" = FAIL ] || continue
  if printf '%s\n' $known | grep -qx "$name"; then
    echo "KNOWN FAILURE $name"
  else
    fail=$((fail + 1))
  fi
done <"$out/summary.txt"
echo "$pass passed, $fail failed"
echo "build ${build_time} s, tests ${run_time} s" | tee "$out/times.txt"
[ "$fail" -eq 0 ] && [ "$pass" -gt 0 ] || exit 1

# merge and report
verilator_coverage --write "$out/merged.dat" "$out"/data/*.dat
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" >/dev/null
python3 dv/coverage/report.py "$out/merged.dat" dv/coverage/exclusions.txt "$out/report.txt" \
  "$out/uncovered.txt" "$minimum"
[ -s "$out/report.txt" ] || { echo "no coverage report" >&2; exit 1; }
