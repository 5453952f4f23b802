#!/bin/bash
# run one proof and its covers, print one line, and pass only if the proof was proved and every
# cover reached
name=$1
sby_file=$2
out=$3
limit=$4
shift 4
sby_cmd=("$@")

mkdir -p "$out"
rm -rf "${out:?}"/*
out=$(cd "$out" && pwd)

# the file lists of a proof are relative to its own folder
cd "$(dirname "$sby_file")" || exit 1
sby_file=$(basename "$sby_file")

has_task() {
  sed -n '/^\[tasks\]/,/^\[/p' "$sby_file" | grep -qx "$1"
}

task_depth() {
  sed -n "s/^$1: depth \([0-9]*\)/\1/p" "$sby_file" | head -1
}

# the engine of a task, from a line of the engines section prefixed with the task or with none
task_engine() {
  local engines
  engines=$(sed -n '/^\[engines\]/,/^\[/p' "$sby_file" | grep -v -e '^\[' -e '^$')
  { grep "^$1: " <<< "$engines" | sed "s/^$1: //"; grep -v '^[a-z]*: ' <<< "$engines"; } | head -1
}

# status of one task: PASS, FAIL, UNKNOWN, ERROR or TIMEOUT, also kept one task a line in
# tasks, where the reach task's witness is "reach reached"
run_task() {
  local task=$1
  local start=$SECONDS
  timeout "$limit" "${sby_cmd[@]}" -f "$sby_file" -d "$out/$task" "$task" > "$out/$task.log" 2>&1
  local rc=$?
  task_time=$((SECONDS - start))
  if [ $rc -eq 124 ]; then
    task_status=TIMEOUT
  else
    task_status=$(awk '{ print $1; exit }' "$out/$task/status" 2>/dev/null)
    [ -n "$task_status" ] || task_status=ERROR
    [ $rc -eq 0 ] || [ "$task_status" != PASS ] || task_status=ERROR
  fi
  task_step=$(grep -o 'step [0-9]*' "$out/$task.log" | tail -1 | awk '{ print $2 }')
  [ "$task" = reach ] || echo "$task $task_status" >> "$out/tasks"
}

# The prove task where there is one, otherwise the bmc task. A bmc task beside a prove task
# that stays undecided still runs, so that the line gives the depth the bounded pass holds to,
# but the proof remains undecided.
total=0
result=undecided
method=
note=

if has_task prove; then
  case $(task_engine prove) in
    "abc "*pdr) method="PDR" ;;
    *) method="k-induction depth $(task_depth prove)" ;;
  esac
  run_task prove
  total=$((total + task_time))
  case $task_status in
    PASS) result=proved ;;
    FAIL) result=failed; note="counterexample at step $task_step, see $out/prove" ;;
    *) note="$task_status after $task_time s" ;;
  esac
fi

if [ $result = undecided ] && has_task bmc; then
  run_task bmc
  total=$((total + task_time))
  if [ -z "$method" ]; then
    method="bounded depth $(task_depth bmc)"
    case $task_status in
      PASS) result=proved ;;
      FAIL) result=failed; note="counterexample at step $task_step, see $out/bmc" ;;
      *) note="$task_status after $task_time s${task_step:+ at step $task_step}, see $out/bmc.log" ;;
    esac
  else
    case $task_status in
      PASS) note="$note; bounded to depth $(task_depth bmc) with no failure" ;;
      FAIL) result=failed; note="$note; bounded counterexample at step $task_step, see $out/bmc" ;;
      *) note="$note; bounded $task_status after $task_time s${task_step:+ at step $task_step}" ;;
    esac
  fi
fi

# The covers show that the environment reaches what the proof is about, so they run after a
# proof. A reach task states a deep cover as an assertion of its negation, whose counterexample
# is the witness, because the bounded engines of the prover find it far sooner than cover mode.
covers=
if [ $result != failed ] && has_task cover; then
  run_task cover
  total=$((total + task_time))
  reached=$(grep -c 'summary: *reached cover statement' "$out/cover.log")
  if [ "$task_status" = PASS ]; then
    covers="covers $reached reached"
  else
    [ $result = undecided ] || result=failed
    covers="covers $task_status, $reached reached, see $out/cover"
  fi
fi
if [ $result != failed ] && has_task reach; then
  run_task reach
  total=$((total + task_time))
  if [ "$task_status" = FAIL ] && grep -q 'failed assertion.*reach_' "$out/reach.log"; then
    covers="${covers:+$covers, }deep cover reached at step $task_step"
    echo "reach reached" >> "$out/tasks"
  else
    echo "reach $task_status" >> "$out/tasks"
    [ $result = undecided ] || result=failed
    covers="${covers:+$covers, }deep cover not reached ($task_status) within depth $(task_depth reach), see $out/reach"
  fi
fi

line="formal $name: $result, $method, ${covers:+$covers, }$total s${note:+ ($note)}"
echo "$line"
if [ $result = proved ]; then echo PASS > "$out/result"; else echo "FAIL ${line#*: }" > "$out/result"; fi
[ $result = proved ]
