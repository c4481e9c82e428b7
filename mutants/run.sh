#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/.."
# The simulator's own text for a failed assertion comes from the tool settings.
assert_message=${SIM_ASSERT_MESSAGE:?SIM_ASSERT_MESSAGE is not set}
table=mutants/table.tsv
work=${BUILD:-build}/mutants
jobs=${MUTANT_JOBS:-4}
mkdir -p "$work"
work=$(cd "$work" && pwd)
results="$work/results.tsv"
: >"$results"

enabled() {
  local file=$1
  local unit
  # A CCL or HDR unit is named with its block, for example ccl_walk for csw_ccl_walk_stack.v.
  unit=$(basename "$file" .v | sed -E 's/^csw_((ccl|hdr)_[a-z]+|[a-z]+).*/\1/')
  grep -qx "$unit" mutants/enabled.txt
}

# One row in a copy of its own; the verdict goes to its own file, so rows can run at once.
run_row() {
  local id=$1
  local file=$2
  local test=$3
  local copy="$work/$id"
  local verdict="$work/$id.verdict"
  local log="$work/$id.logs/$test.log"
  local result
  local ran=0
  local module

  # Results of an earlier run would pass for this one's.
  rm -rf "$work/$id.logs" "$work/$id.out" "$work/$id.elab" "$work/$id.eqy" "$verdict" "$copy"
  mkdir -p "$copy"
  git ls-files -z | xargs -0 cp --parents -t "$copy"
  if ! python3 mutants/apply.py "$id" "$copy/$file"; then
    printf '%s\tgone\n' "$id" >"$verdict"
    rm -rf "$copy"
    return
  fi
  if ! (cd "$copy" && make --no-print-directory elab >"$work/$id.elab" 2>&1); then
    echo "NOBUILD $id: the design read refuses it, see $work/$id.elab; take the row out of the table"
    printf '%s\tnobuild\n' "$id" >"$verdict"
    rm -rf "$copy"
    return
  fi
  (cd "$copy" && timeout 900 make --no-print-directory "test-$test" LOG_DIR="$work/$id.logs" >"$work/$id.out" 2>&1)
  result=$(cat "$work/$id.logs/$test.result" 2>/dev/null)
  if grep -q -E '^CSW_TEST_RESULT (PASS|FAIL)' "$log" 2>/dev/null ||
    grep -q -F "$assert_message" "$log" 2>/dev/null; then ran=1; fi
  if [ $ran -eq 1 ] && [[ "$result" == FAIL* ]]; then
    echo "KILLED $id by $test"
    printf '%s\tkilled\n' "$id" >"$verdict"
  elif [ $ran -eq 1 ] && [[ "$result" == PASS* ]]; then
    module=$(grep -P "^$id\t" mutants/equivalent.txt 2>/dev/null | cut -f2)
    if [ -n "$module" ] && mutants/prove.sh "$id" "$module" "$work/$id.eqy"; then
      echo "EQUIVALENT $id (proved by eqy)"
      printf '%s\tequivalent\n' "$id" >"$verdict"
    elif grep -q -E "^$id\b" mutants/waivers.txt 2>/dev/null; then
      echo "WAIVED $id ($(grep -E "^$id\b" mutants/waivers.txt | cut -f2-))"
      printf '%s\twaived\n' "$id" >"$verdict"
    else
      echo "SURVIVED $id $file ($test)"
      printf '%s\tsurvived\n' "$id" >"$verdict"
    fi
  else
    echo "ERROR $id: no result (build error, crash or time-out), see $work/$id.out"
    printf '%s\terror\n' "$id" >"$verdict"
  fi
  rm -rf "$copy"
}

ids=("$@")
found=()
while IFS=$'\t' read -r id file _ _ _ _ test; do
  case "$id" in \#* | "") continue ;; esac
  if [ ${#ids[@]} -gt 0 ]; then
    [[ " ${ids[*]} " == *" $id "* ]] || continue
  else
    enabled "$file" || continue
  fi
  found+=("$id")
  while [ "$(jobs -r -p | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
  run_row "$id" "$file" "$test" &
done <"$table"
wait

# A row without a verdict did not finish, which counts as not run.
killed=0
survived=0
broken=0
for id in "${found[@]}"; do
  if [ -s "$work/$id.verdict" ]; then
    cat "$work/$id.verdict" >>"$results"
  else
    echo "ERROR $id: no verdict"
    printf '%s\terror\n' "$id" >>"$results"
  fi
done
killed=$(grep -c -P '\tkilled$' "$results")
survived=$(grep -c -P '\tsurvived$' "$results")
broken=$(grep -c -P '\t(gone|nobuild|error)$' "$results")
for id in "${ids[@]}"; do
  [[ " ${found[*]} " == *" $id "* ]] || { echo "ERROR $id: no such row in $table"; broken=$((broken + 1)); }
done
[ ${#found[@]} -gt 0 ] || { echo "ERROR no mutant selected"; broken=$((broken + 1)); }
echo "mutants: $killed killed, $survived survived, $broken not run"
[ $survived -eq 0 ] && [ $broken -eq 0 ]
