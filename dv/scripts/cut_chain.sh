#!/bin/bash
# one chain of power cuts: each run starts the simulator anew, loads the flash and the expected
# contents that the run before it saved, and saves its own for the next
# usage: cut_chain.sh DIR SEED CUTS LIMIT BUILD_STATUS [-f PLUSARGS] [-n PLUSARGS] -- COMMAND
# -f and -n give the plusargs of the first run and of the later ones; @SEED@ in COMMAND takes
# each run's seed
dir=$1
seed=$2
cuts=$3
limit=$4
build_status=$5
shift 5
first="+test=top_powercut"
next="+test=top_powercut"
while [ "$1" != -- ] && [ $# -gt 0 ]; do
  case $1 in
    -f) first=$2 ;;
    -n) next=$2 ;;
  esac
  shift 2
done
shift

mkdir -p "$dir"
cd "$dir" || exit 0
rm -rf result runs times cut*

verdict() {
  echo "$1" > result
  exit 0
}

# processor seconds of this shell's children, which the builtin only gives in this shell
child_seconds() {
  times > .times
  child_cpu=$(awk 'NR == 2 { gsub(/[ms]/, " "); print $1 * 60 + $2 + $3 * 60 + $4 }' .times)
  rm -f .times
}

[ "$(cat "$build_status" 2>/dev/null)" = ok ] || verdict "FAIL build failed, see $(dirname "$build_status")/build.log"

# a run after a failure formats again, so every chain runs all its cuts
fresh=1
failures=0
first_failure=
for ((k = 0; k < cuts; k++)); do
  run_seed=$((seed * 1000 + k))
  here=cut$k
  mkdir -p $here
  args=()
  for word in "$@"; do
    args+=("${word//@SEED@/$run_seed}")
  done
  if [ $fresh -eq 1 ]; then
    plusargs=$first
  else
    plusargs="$next +nand_load=../cut$((k - 1))/nand.txt +model_load=../cut$((k - 1))/model.txt"
  fi
  began=$(date +%s)
  child_seconds
  cpu_before=$child_cpu
  (cd $here && timeout "$limit" "${args[@]}" +seed=$run_seed $plusargs +nand_save=nand.txt \
    +model_save=model.txt > log 2>&1)
  rc=$?
  child_seconds
  echo "$k $(($(date +%s) - began)) $(awk -v a="$cpu_before" -v b="$child_cpu" 'BEGIN { print b - a }')" >> times
  cycle=$(sed -n 's/.*\(power cut\|shutdown requested\) at cycle \([0-9]*\).*/\2/p' $here/log | tail -1)
  why=
  if [ $rc -eq 124 ]; then
    why="timed out after $limit s"
  elif [ $rc -ne 0 ] && ! grep -q '^FAIL' $here/log; then
    why="exit code $rc"
  elif grep -q '^FAIL' $here/log; then
    why=$(grep -m1 'ERROR' $here/log | sed 's/^\[[0-9]*\] ERROR //')
    why=${why:-reported a failure}
  elif ! grep -q '^PASS' $here/log; then
    why="no PASS line"
  elif [ ! -s $here/nand.txt ] || [ ! -s $here/model.txt ]; then
    why="saved no flash or model state"
  fi
  if [ -n "$why" ]; then
    echo "$k $run_seed ${cycle:-none} FAIL $why" >> runs
    failures=$((failures + 1))
    [ -z "$first_failure" ] && first_failure="cut $((k + 1)), run seed $run_seed, cut cycle ${cycle:-none}: $why ($dir/$here/log)"
    fresh=1
    continue
  fi
  echo "$k $run_seed ${cycle:-none} PASS" >> runs
  [ $fresh -eq 0 ] && rm -f cut$((k - 1))/nand.txt cut$((k - 1))/model.txt
  fresh=0
done
[ $failures -eq 0 ] || verdict "FAIL $failures of $cuts cuts, first at $first_failure"
verdict PASS
