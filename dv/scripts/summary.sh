#!/bin/bash
# print one line per run and the totals, and fail on any unexpected failure
out=$1
known_file=$2
shift 2

failed=0

# known failures of tests: the name, the fixed text of the one failure it is known for, and the reason
declare -A known_key
declare -A known_reason
if [ -f "$known_file" ]; then
  number=0
  while IFS= read -r line; do
    number=$((number + 1))
    entry=${line%%#*}
    read -r name key <<< "$entry"
    case $name in
      "" | formal/* | mutant/*) continue ;;
    esac
    if [ -z "$key" ] || [[ $line != *#* ]] || [ -n "${known_key[$name]+set}" ]; then
      echo "FAIL  $known_file line $number: not a test name, a failure message and # reason, or listed twice"
      failed=$((failed + 1))
      continue
    fi
    known_key[$name]=$key
    known_reason[$name]=${line#*#}
  done < "$known_file"
fi

# A listed run is a known failure only if it ended in the testbench's $fatal and every line that
# reports a failure holds the key. The top-level testbench closes with a verdict line that counts
# its errors and a $fatal naming the test, so those two are checked by their count and name.
# Whatever follows the first line that reports a fatal is the simulator's closing output.
known_outcome() {
  local dir=$1 name=${2#top/} seed=$3 key=$4
  if [[ $2 == chain/* ]]; then
    known_chain_outcome "$dir" "$key"
    return
  fi
  [ "$(cat "$dir/result" 2>/dev/null)" = "FAIL exit code 1" ] || return 1
  known_log "$dir/log" "$name" "$seed" "$key"
}

# A chain is a known failure only if a cut failed and every cut that failed is one on its own log,
# named by the test and run seed of its verdict line.
known_chain_outcome() {
  local dir=$1 key=$2 cut run_seed cycle verdict rest name failed=0
  [[ $(cat "$dir/result" 2>/dev/null) == FAIL* ]] && [ -s "$dir/runs" ] || return 1
  while read -r cut run_seed cycle verdict rest; do
    [ "$verdict" = FAIL ] || continue
    name=$(sed -n "s/^FAIL: \([^ ]*\) seed $run_seed, .*/\1/p" "$dir/cut$cut/log" 2>/dev/null | head -1)
    [ -n "$name" ] && known_log "$dir/cut$cut/log" "$name" "$run_seed" "$key" || return 1
    failed=$((failed + 1))
  done < "$dir/runs"
  [ "$failed" -gt 0 ]
}

known_log() {
  local log=$1 name=$2 seed=$3 key=$4
  [ -f "$log" ] || return 1
  awk -v key="$key" -v verdict="FAIL: $name seed $seed, " -v closing="$name failed" '
    /^\[[0-9]+\] ERROR / {
      errors++
      if (index($0, key)) keyed++; else other++
      next
    }
    index($0, verdict) == 1 {
      verdicts++
      if (match($0, /, [0-9]+ errors,/)) counted = substr($0, RSTART + 2, RLENGTH - 10) + 0; else other++
      next
    }
    /^FAIL|ERROR|FATAL|[Ee]rror:|[Ff]atal:/ {
      if (/FATAL|[Ff]atal:/) {
        if (index($0, key)) keyed++
        else if (!verdicts || !index($0, closing)) other++
        fatal = 1
        exit
      }
      if (index($0, key)) keyed++; else other++
    }
    END {
      exit !(fatal && keyed > 0 && other == 0 && verdicts <= 1 && (!verdicts || counted == errors))
    }' "$log"
}

passed=0
expected=0
for run in "$@"; do
  test=${run%@*}
  seed=${run##*@}
  result=$(cat "$out/$run/result" 2>/dev/null || echo "FAIL no result")
  if [ "$result" = PASS ]; then
    if [ -n "${known_key[$test]+set}" ]; then
      echo "XPASS $test seed $seed: listed as a known failure, take it off the list"
      failed=$((failed + 1))
    else
      echo "PASS  $test seed $seed"
      passed=$((passed + 1))
    fi
  elif [ -n "${known_key[$test]+set}" ] && known_outcome "$out/$run" "$test" "$seed" "${known_key[$test]}"; then
    echo "XFAIL $test seed $seed: ${known_key[$test]} (known:${known_reason[$test]})"
    expected=$((expected + 1))
  elif [ -n "${known_key[$test]+set}" ]; then
    echo "FAIL  $test seed $seed: ${result#FAIL }, not only the known failure \"${known_key[$test]}\"" \
      "($out/$run/log)"
    failed=$((failed + 1))
  else
    echo "FAIL  $test seed $seed: ${result#FAIL } ($out/$run/log)"
    failed=$((failed + 1))
  fi
done

if [ $# -eq 0 ]; then
  echo "no tests found"
  failed=$((failed + 1))
fi
echo "known failures: $expected"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
