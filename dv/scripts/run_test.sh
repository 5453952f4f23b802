#!/bin/bash
# run one simulation in its own folder and record PASS or FAIL with a reason
dir=$1
limit=$2
build_status=$3
shift 4

mkdir -p "$dir"
cd "$dir" || exit 0
rm -f result log seconds

verdict() {
  echo "$1" > result
  exit 0
}

if [ "$(cat "$build_status" 2>/dev/null)" != ok ]; then
  verdict "FAIL build failed, see $(dirname "$build_status")/build.log"
fi
case " $* " in
  *" none "*) verdict "FAIL no seeds" ;;
esac

# processor seconds of this shell's children, which the builtin only gives in this shell
child_seconds() {
  times > .times
  child_cpu=$(awk 'NR == 2 { gsub(/[ms]/, " "); print $1 * 60 + $2 + $3 * 60 + $4 }' .times)
  rm -f .times
}

began=$SECONDS
timeout "$limit" "$@" > log 2>&1
rc=$?
child_seconds
echo "$((SECONDS - began)) $child_cpu" > seconds

if [ $rc -eq 124 ]; then
  verdict "FAIL timed out after $limit s"
elif [ $rc -eq 127 ]; then
  verdict "FAIL simulator not found"
elif [ $rc -ne 0 ]; then
  verdict "FAIL exit code $rc"
elif grep -q '^FAIL' log; then
  verdict "FAIL reported a failure with exit code 0"
elif ! grep -q '^PASS' log; then
  verdict "FAIL no PASS line"
fi
verdict PASS
