#!/bin/bash
# totals of the power-cut chains in one folder, with the seed and cut cycle of every failure
out=$1
shift

cuts=0
passed=0
failed=0
for seed in "$@"; do
  runs=$out/$seed/runs
  if [ -f "$runs" ]; then
    while read -r index run_seed cycle verdict why; do
      cuts=$((cuts + 1))
      if [ "$verdict" = PASS ]; then
        passed=$((passed + 1))
      else
        failed=$((failed + 1))
        echo "FAIL  seed $seed cut $((index + 1)), run seed $run_seed, cut cycle $cycle: $why" \
          "($out/$seed/cut$index/log)"
      fi
    done < "$runs"
  fi
  result=$(cat "$out/$seed/result" 2>/dev/null || echo "FAIL no result")
  if [ "$result" != PASS ] && ! grep -q FAIL "$runs" 2>/dev/null; then
    failed=$((failed + 1))
    echo "FAIL  seed $seed: ${result#FAIL }"
  fi
done

if [ $# -eq 0 ]; then
  echo "no seeds found"
  failed=1
fi
echo "power cuts: $cuts run, $passed passed, $failed failed"
[ $failed -eq 0 ]
