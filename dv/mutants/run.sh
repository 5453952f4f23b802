#!/bin/bash
# run every mutant of the joined units on its own copy of the tree, one seed each
# usage: run.sh TABLE OUT_DIR "UNITS" JOBS TIME_LIMIT SIM [EQUIV]
# EQUIV no leaves the rows of eqy unproved and lists them as not run
table=$1
out=$2
units=" $3 "
jobs=$4
limit=$5
sim=$6
equiv=${7:-yes}

first_seed() {
  local folder=dv/unit/$1
  [[ $1 == top/* ]] && folder=dv/top
  sed -e 's/#.*//' "$folder/seeds" 2> /dev/null | awk 'NF { print $1; exit }'
}

# copy the tree to $1, apply row $2 unless it is empty, and run test $3 there
run_copy() {
  local dir=$1 row=$2 test=$3 id file line old new seed result
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv doc sw tools Makefile "$dir"
  if [ -n "$row" ]; then
    IFS=$'\t' read -r id _ file line _ old new _ _ <<< "$row"
    if ! OLD=$old NEW=$new awk -v target="$line" '
        NR == target {
          text = $0
          sub(/^[ \t]+/, "", text)
          sub(/[ \t]+$/, "", text)
          if (text != ENVIRON["OLD"]) exit 1
          match($0, /^[ \t]*/)
          $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
          found = 1
        }
        { print }
        END { if (!found) exit 1 }' "$file" > "$dir/$file"; then
      echo "error: old text not found at $file:$line" > "$dir/verdict"
      return
    fi
  fi

  # a row whose test is eqy is proved equivalent to the unchanged tree with its own configuration
  if [ "$test" = eqy ]; then
    mkdir -p "$dir/equiv"
    sed -e "s|@GOLD@|$(pwd)|g" -e "s|@GATE@|$dir|g" "dv/mutants/equiv/$id.eqy" > "$dir/equiv/$id.eqy"
    (cd "$dir/equiv" && timeout $((limit * 10)) eqy -f -j "$jobs" "$id.eqy" > eqy.log 2>&1)
    if grep -q "Successfully proved designs equivalent" "$dir/equiv/$id/logfile.txt" 2> /dev/null &&
        grep -q "DONE (PASS" "$dir/equiv/$id/logfile.txt"; then
      echo "equivalent"
    elif grep -q "partitions not equivalent" "$dir/equiv/$id/logfile.txt" 2> /dev/null; then
      echo "survived"
    else
      echo "error: equivalence not decided, see equiv/eqy.log"
    fi > "$dir/verdict"
    return
  fi

  # a row whose test is formal/NAME is proved equivalent by that proof, run on the mutant's copy
  if [[ $test == formal/* ]]; then
    make -C "$dir" --no-print-directory "formal.${test#formal/}" FORMAL_TIMEOUT=$((limit * 10)) > "$dir/formal.log" 2>&1
    result=$(cat "$dir/build/formal/${test#formal/}/result" 2> /dev/null || echo "FAIL no result")
    case $result in
      PASS) echo "equivalent" ;;
      "FAIL failed"*) echo "survived" ;;
      *) echo "error: proof ${result#FAIL }, see formal.log" ;;
    esac > "$dir/verdict"
    return
  fi

  seed=$(first_seed "$test")
  if [ -z "$seed" ]; then
    echo "error: test $test has no seed" > "$dir/verdict"
    return
  fi
  echo "$seed" > "$dir/$([[ $test == top/* ]] && echo dv/top || echo "dv/unit/$test")/seeds"
  make -C "$dir" --no-print-directory test T="$test" SIM="$sim" JOBS=1 TEST_TIMEOUT="$limit" > "$dir/make.log" 2>&1
  result=$(cat "$dir/build/$sim/$test@$seed/result" 2> /dev/null || echo "FAIL no result")

  # only a failing test kills; a build error, a time-out or a crash is an error of the run
  case $result in
    PASS) echo "survived" ;;
    "FAIL build failed"* | "FAIL timed out"* | "FAIL simulator not found"* | "FAIL no result"*)
      echo "error: ${result#FAIL }" ;;
    "FAIL exit code "*)
      if [ "${result#FAIL exit code }" -ge 126 ]; then echo "error: ${result#FAIL }"; else echo "killed"; fi ;;
    *) echo "killed" ;;
  esac > "$dir/verdict"
}
export -f run_copy first_seed
export sim limit

mapfile -t rows < <(grep -v -e '^#' -e '^id' "$table" | awk -F '\t' 'NF')
joined=()
for row in "${rows[@]}"; do
  IFS=$'\t' read -r _ unit _ <<< "$row"
  [[ $units == *" $unit "* ]] && joined+=("$row")
done
tests=$(printf '%s\n' "${joined[@]}" | cut -f 8 | grep -v -x -e eqy -e 'formal/.*' | sort -u)

# the unchanged tree must pass every test first, or no kill means anything
{
  for test in $tests; do
    printf '%s\0%s\0%s\0' "$out/base/${test//\//_}" "" "$test"
  done
  for row in "${joined[@]}"; do
    [ "$equiv" = no ] && [ "$(cut -f 8 <<< "$row")" = eqy ] && continue
    printf '%s\0%s\0%s\0' "$out/$(cut -f 1 <<< "$row")" "$row" "$(cut -f 8 <<< "$row")"
  done
} | xargs -0 -n 3 -P "$jobs" bash -c 'run_copy "$@"' _

# survivors still waiting for a test or an equivalence proof are listed as known failures,
# mutant/ID survived
known=$(sed -n 's|^mutant/\([0-9]*\)[[:space:]]\+survived[[:space:]]*#.*|\1|p' dv/known_failures.txt 2> /dev/null)
killed=0
proved=0
survived=0
known_survived=0
waived=0
errors=0
not_run=0
for test in $tests; do
  verdict=$(cat "$out/base/${test//\//_}/verdict" 2> /dev/null)
  if [ "$verdict" != survived ]; then
    echo "error: unchanged tree fails test $test (${verdict:-no verdict}), see $out/base/${test//\//_}"
    errors=$((errors + 1))
  fi
done
for row in "${joined[@]}"; do
  IFS=$'\t' read -r id unit file line class _ _ test waiver <<< "$row"
  verdict=$(cat "$out/$id/verdict" 2> /dev/null || echo "error: no verdict")
  where="$id $unit $class $file:$line ($test)"
  if [ "$equiv" = no ] && [ "$test" = eqy ]; then
    not_run=$((not_run + 1))
    echo "not run   $where: the equivalence proof runs in make mutants only"
    continue
  fi
  case $verdict in
    killed | equivalent)
      if grep -qx "$id" <<< "$known"; then
        errors=$((errors + 1))
        echo "XKILLED   $where: $verdict but listed as a known survivor, take it off the list"
      elif [ "$verdict" = killed ]; then
        killed=$((killed + 1))
        echo "killed    $where"
      else
        proved=$((proved + 1))
        echo "proved    $where: equivalent"
      fi ;;
    survived)
      if [ "$waiver" != - ] && [ -n "$waiver" ]; then
        waived=$((waived + 1))
        echo "waived    $where: $waiver"
      elif grep -qx "$id" <<< "$known"; then
        known_survived=$((known_survived + 1))
        echo "XSURVIVED $where (known failure)"
      else
        survived=$((survived + 1))
        echo "SURVIVED  $where"
      fi ;;
    *)
      errors=$((errors + 1))
      echo "ERROR     $where: ${verdict#error: }, see $out/$id" ;;
  esac
done
if [ "$(grep -v -e '^#' -e '^id' "$table" | cut -f 9 | grep -c -v -e '^-$' -e '^$')" -gt 2 ]; then
  echo "more than two rows are waived"
  errors=$((errors + 1))
fi

left_out=
[ $not_run -eq 0 ] || left_out=", $not_run not run"
echo "mutants: $((${#joined[@]} - not_run)) run, $killed killed, $proved proved equivalent, $survived survived, $known_survived known survivors, $waived waived, $errors errors$left_out"
[ ${#joined[@]} -gt 0 ] && [ $survived -eq 0 ] && [ $errors -eq 0 ]
