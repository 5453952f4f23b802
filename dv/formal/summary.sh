#!/bin/bash
# totals of the proofs, failing on any failure that the known failures do not list as formal/NAME
out=$1
known_file=$2
shift 2

passed=0
failed=0
expected=0
for name in "$@"; do
  result=$(cat "$out/$name/result" 2>/dev/null || echo "FAIL no result")
  listed=$(grep -E "^formal/$name[[:space:]]*#" "$known_file" 2>/dev/null | head -1)
  if [ "$result" = PASS ]; then
    [ -z "$listed" ] || echo "XPASS formal/$name (listed as a known failure)"
    passed=$((passed + 1))
  elif [ -n "$listed" ]; then
    echo "XFAIL formal/$name: ${result#FAIL } (known:${listed#*#})"
    expected=$((expected + 1))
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
