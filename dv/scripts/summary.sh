#!/bin/bash
# print one line per run and the totals, and fail on any unexpected failure
out=$1
known_file=$2
shift 2

declare -A known
if [ -f "$known_file" ]; then
  while IFS= read -r line; do
    name=${line%%#*}
    name=${name//[[:space:]]/}
    [ -n "$name" ] && known[$name]=${line#*#}
  done < "$known_file"
fi

passed=0
failed=0
expected=0
for run in "$@"; do
  test=${run%@*}
  seed=${run##*@}
  result=$(cat "$out/$run/result" 2>/dev/null || echo "FAIL no result")
  if [ "$result" = PASS ]; then
    if [ -n "${known[$test]+set}" ]; then
      echo "XPASS $test seed $seed (listed as a known failure)"
    else
      echo "PASS  $test seed $seed"
    fi
    passed=$((passed + 1))
  elif [ -n "${known[$test]+set}" ]; then
    echo "XFAIL $test seed $seed: ${result#FAIL } (known:${known[$test]})"
    expected=$((expected + 1))
  else
    echo "FAIL  $test seed $seed: ${result#FAIL } ($out/$run/log)"
    failed=$((failed + 1))
  fi
done

if [ $# -eq 0 ]; then
  echo "no tests found"
  failed=1
fi
echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
