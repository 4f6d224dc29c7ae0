#!/usr/bin/env bash
# Applies each row of the mutant table to a copy of the tree and runs the row's
# test there. A row is killed when its test fails. A row whose test is
# "equivalent" passes when its equivalence proof against the original holds.
# A row whose copy does not build or whose line no longer holds the old text is
# reported as such, and so is a row whose test already fails on the tree itself.
set -u
root=$(pwd)

# table, work folder and row filter
table=${MUTANT_TABLE:-dv/mutants/mutants.tsv}
case $table in /*) ;; *) table=$root/$table ;; esac
work=${MUTANT_OUT:-build/mutants}
case $work in /*) ;; *) work=$root/$work ;; esac
mkdir -p "$work"
rm -rf "$work/base" "$work/summary.txt" "$work/base_failed.txt"

rows() {
  grep -v '^#' "$table" | grep -v '^\s*$' |
    { if [ -n "${FILTER:-}" ]; then grep -E "$FILTER"; else cat; fi; }
}

lists=$(ls dv/*.list dv/unit/*/tests.list)

# every named test must pass on the tree itself, or its kills mean nothing
tests=$(rows | cut -f7 | grep -vx equivalent | sort -u | paste -sd'|')
if [ -n "$tests" ]; then
  TEST_OUT=$work/base FILTER="^($tests) " JOBS=${JOBS:-$(nproc)} \
    bash tools/run_tests.sh $lists >"$work/base.log" 2>&1
  grep '^FAIL ' "$work/base/summary.txt" | awk '{print $2}' >"$work/base_failed.txt"
fi
touch "$work/base_failed.txt"

run_row() {
  local id=$1 unit=$2 file=$3 line=$4 kind=$5 op=$6 test=$7 old=$8 new=$9
  local copy=$work/$id
  if [ "$test" != "equivalent" ] && grep -qE "^($test)\$" "$work/base_failed.txt"; then
    echo "BASEFAIL $id $unit $test"
    return
  fi
  rm -rf "$copy"
  mkdir -p "$copy"
  tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
  local current
  current=$(sed -n "${line}p" "$copy/$file" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  local expect
  expect=$(printf '%s' "$old" | sed 's/^[[:space:]]*//;s/[[:space:]]*$//')
  if [ "$current" != "$expect" ]; then
    # the line may have moved; it is still the same fault when its text stands once in the file
    local found
    found=$(awk -v want="$expect" '{ t = $0; gsub(/^[ \t]+|[ \t]+$/, "", t); if (t == want) print NR }' "$copy/$file")
    if [ "$(printf '%s\n' "$found" | grep -c .)" -ne 1 ]; then
      echo "GONE $id $file:$line"
      rm -rf "$copy"
      return
    fi
    line=$found
  fi
  # the proof reads the unchanged design from here
  mkdir -p "$copy/build/original"
  cp -r "$copy/rtl" "$copy/build/original/"
  local indent
  indent=$(sed -n "${line}p" "$copy/$file" | sed 's/[^[:space:]].*//')
  NEW_TEXT="$indent$new" LINE="$line" perl -i -pe 'if ($. == $ENV{LINE}) { $_ = $ENV{NEW_TEXT} . "\n" }' "$copy/$file"
  if ! (cd "$copy" && slang -q -f rtl/mpc.f --top mpc_top) >"$copy.log" 2>&1; then
    echo "NOBUILD $id $file:$line"
    rm -rf "$copy"
    return
  fi
  if [ "$test" = "equivalent" ]; then
    # the original and the mutated unit are proved equal
    if (cd "$copy" && eqy -j 2 -f "dv/mutants/equiv/$id.eqy" -d "build/equiv_$id") >"$copy.log" 2>&1; then
      echo "EQUIVALENT $id $unit"
    else
      echo "UNPROVED $id $unit"
    fi
    rm -rf "$copy"
    return
  fi
  if (cd "$copy" && FILTER="^$test " JOBS=1 bash tools/run_tests.sh $lists) >"$copy.log" 2>&1; then
    echo "SURVIVED $id $unit $test"
  elif grep -q "0 passed, 0 failed" "$copy.log"; then
    echo "NOTEST $id $unit $test"
  else
    echo "KILLED $id $unit $test"
  fi
  rm -rf "$copy"
}
export -f run_row
export root work table lists

rows | while IFS=$'\t' read -r id unit file line kind op test old new; do
  printf '%s\0' "$id" "$unit" "$file" "$line" "$kind" "$op" "$test" "$old" "$new"
done | xargs -0 -n 9 -P "${JOBS:-$(nproc)}" bash -c 'run_row "$@"' _ | tee "$work/summary.txt"

# a row that printed no result counts as failed
total=$(rows | wc -l)
passed=$(grep -cE '^(KILLED|EQUIVALENT) ' "$work/summary.txt")
killed=$(grep -c '^KILLED ' "$work/summary.txt")
equivalent=$(grep -c '^EQUIVALENT ' "$work/summary.txt")
echo "mutants: $total rows, $killed killed, $equivalent equivalent"
echo "$passed passed, $((total - passed)) failed"
[ "$passed" -eq "$total" ] && [ "$passed" -gt 0 ]
