#!/bin/bash
# totals of the proofs, failing on any failure other than one that the known failures list as
# formal/NAME undecided
out=$1
known_file=$2
shift 2

passed=0
failed=0
expected=0

# A proof listed as undecided is a known failure only if its main task (prove, or bmc where there
# is no prove task) ran out of time or ended unknown, and every other task came out as a proved
# proof needs: the bounded pass with no failure, every cover reached and the deep cover's witness.
known_outcome() {
  local dir=$1
  [[ $(cat "$dir/result" 2>/dev/null) == "FAIL undecided, "* ]] || return 1
  awk 'NR == 1 { main = ($2 == "TIMEOUT" || $2 == "UNKNOWN") && ($1 == "prove" || $1 == "bmc"); next }
    !(($1 == "bmc" && $2 == "PASS") || ($1 == "cover" && $2 == "PASS") || ($1 == "reach" && $2 == "reached")) { other++ }
    END { exit !(main && other == 0) }' "$dir/tasks" 2>/dev/null
}

for name in "$@"; do
  result=$(cat "$out/$name/result" 2>/dev/null || echo "FAIL no result")
  listed=$(grep -E "^formal/$name[[:space:]]" "$known_file" 2>/dev/null)
  read -r _ key extra <<< "${listed%%#*}"
  if [ -n "$listed" ] && { [ "$(wc -l <<< "$listed")" -ne 1 ] || [[ $listed != *#* ]] || [ "$key" != undecided ] ||
      [ -n "$extra" ]; }; then
    echo "FAIL  formal/$name: listed in $known_file other than once as formal/$name undecided # reason"
    failed=$((failed + 1))
  elif [ "$result" = PASS ] && [ -n "$listed" ]; then
    echo "XPASS formal/$name: listed as a known failure, take it off the list"
    failed=$((failed + 1))
  elif [ "$result" = PASS ]; then
    passed=$((passed + 1))
  elif [ -n "$listed" ] && known_outcome "$out/$name"; then
    echo "XFAIL formal/$name: ${result#FAIL } (known:${listed#*#})"
    expected=$((expected + 1))
  elif [ -n "$listed" ]; then
    echo "FAIL  formal/$name: ${result#FAIL }, not the known undecided proof with its other tasks passing"
    failed=$((failed + 1))
  else
    echo "FAIL  formal/$name: ${result#FAIL }"
    failed=$((failed + 1))
  fi
done

if [ $# -eq 0 ]; then
  echo "formal: no proofs found"
  failed=1
fi
echo "formal: $passed passed, $expected known failures, $failed failed"
[ $failed -eq 0 ]
