#!/usr/bin/env bash
# Plant one mutant of tests/mutants/mutants.tsv in a copy of the tree and run its test there.
# Run from the top of the tree: run_mutant.sh ID OUT_DIR. Writes OUT_DIR/ID/result as killed,
# survived, equivalent or error. Only a test that ran to a failure counts as a kill.
set -uo pipefail
id=$1
dir=$(realpath -m "$2/$id")
limit=${MUTANT_TIMEOUT:-840}
row=$(awk -F'\t' -v id="$id" '$1 == id' tests/mutants/mutants.tsv)
IFS=$'\t' read -r _ file line old new _ test expect <<<"$row"

finish() {
  echo "$1" >"$dir/result"
  echo "mutant $id ($file:$line, $test): $1${2:+ ($2)}"
  [[ $1 == killed || $1 == equivalent || ($1 == survived && $expect == waived*) ]]
  exit
}

rm -rf "$dir" && mkdir -p "$dir/gold/rtl" || exit 1
[[ -n $row ]] || finish error "not in the table"
cp -r rtl checkers tests formal flow lint Makefile "$dir/"
cp rtl/*.v rtl/*.vh "$dir/gold/rtl/"

# The line must hold exactly the recorded text; the fault keeps the line's indentation.
actual=$(sed -n "${line}p" "$file" | sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//')
[[ $actual == "$old" ]] || finish error "line holds '$actual'"
awk -v n="$line" -v text="$new" \
  'NR == n { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) text } { print }' \
  "$file" >"$dir/$file"
! cmp -s "$file" "$dir/$file" || finish error "fault leaves the line unchanged"

cd "$dir" || exit 1
if [[ $test == eqy/* ]]; then
  # Equivalence proof: gold is the unit as released, gate the mutated copy.
  timeout "$limit" eqy -f "tests/mutants/$test" -d eqy >eqy.log 2>&1
  rc=$?
  ((rc == 124)) && finish error "eqy timed out after ${limit}s"
  ((rc == 0)) && finish equivalent
  finish survived "eqy found no equivalence, see eqy.log"
fi

# The outer limit fires before the test's own time-out, so a wall-clock stop is never a FAIL.
env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL timeout "$limit" make --no-print-directory BUILD=build \
  "$test.timeout=$((limit + 60))" "run-$test" >make.log 2>&1
rc=$?
((rc == 124)) && finish error "timed out after ${limit}s"
((rc == 0)) || finish error "did not build, see make.log"
log=build/$test
[[ $(cat "$log/result" 2>/dev/null) == PASS ]] && finish survived
first=$(cat "$log/sim.log" "$log/post.log" 2>/dev/null | grep -E '^FAIL|%Error' | grep -v '^FAIL pre step')
[[ -n $first ]] && finish killed "${first%%$'\n'*}"
finish error "test failed without a FAIL line or an assertion error"
