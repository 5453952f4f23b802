#!/bin/bash
# run one proof and its covers, print one line, and pass only if both passed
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

# status of one task: PASS, FAIL, UNKNOWN, ERROR or TIMEOUT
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
}

# the prove task first, and the bmc task where there is none or induction stays open
total=0
method=
result=FAIL
note=

if has_task prove; then
  run_task prove
  total=$((total + task_time))
  case $task_status in
    PASS)
      result=PASS
      method="k-induction depth $(task_depth prove)"
      ;;
    FAIL)
      note="counterexample at step $task_step, see $out/prove"
      method="k-induction"
      ;;
    *)
      note="induction did not close within depth $(task_depth prove) ($task_status after $task_time s)"
      ;;
  esac
fi

if [ -z "$method" ]; then
  run_task bmc
  total=$((total + task_time))
  case $task_status in
    PASS)
      result=PASS
      method="bounded depth $(task_depth bmc)"
      ;;
    FAIL)
      method="bounded"
      note="${note:+$note; }counterexample at step $task_step, see $out/bmc"
      ;;
    *)
      method="bounded"
      note="${note:+$note; }$task_status after $task_time s at step ${task_step:-0} of $(task_depth bmc)"
      ;;
  esac
fi

# the covers show that the environment reaches what the proof is about, so they run after a pass
covers=
if [ "$result" = PASS ] && has_task cover; then
  run_task cover
  total=$((total + task_time))
  reached=$(grep -c 'summary: *reached cover statement' "$out/cover.log")
  if [ "$task_status" = PASS ]; then
    covers="covers $reached reached"
  else
    result=FAIL
    covers="covers $task_status, $reached reached, see $out/cover"
  fi
fi

line="formal $name: $result, $method, ${covers:+$covers, }$total s${note:+ ($note)}"
echo "$line"
if [ "$result" = PASS ]; then echo PASS > "$out/result"; else echo "FAIL ${line#*: }" > "$out/result"; fi
[ "$result" = PASS ]
