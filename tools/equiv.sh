#!/bin/bash
# prove a synthesized or routed netlist equal to its RTL
# usage: equiv.sh NETLIST TOP "LISTS" "DEFINES" "LIBS" STAGES FOLDER ["PARAMETERS"]
netlist=$1
top=$2
lists=$3
defines=$4
libs=$5
stages=$6
folder=$7
parameters=$8

# the checker refuses links and inputs in its own folder, so it runs in the real folder with the inputs below it
mkdir -p "$folder/in"
folder=$(realpath "$folder")
rm -rf "$folder/in/"*
cp "$netlist" "$folder/in/net.v"
cp -r "$stages" "$folder/in/stages"

args=()
for list in $lists; do args+=(-F "$list"); done
for define in $defines; do args+=(-D "$define"); done
for parameter in $parameters; do args+=(-G "$parameter"); done
for lib in $libs; do args+=(--lib "$lib"); done
if ! gatesyn ref --top "$top" "${args[@]}" -o "$folder/in/ref.v" --findings "$folder/in/findings.txt" \
    > "$folder/ref.log" 2>&1; then
  cat "$folder/ref.log"
  exit 1
fi

# an x of the RTL that the reference reports may take any value in the netlist
golden_x=free
if grep -q -E '^(x|undriven|full_case|parallel_case) ' "$folder/in/findings.txt"; then
  golden_x=dont_care
  echo "equivalence $top: the reference has x values, so golden_x is dont_care (see $folder/in/findings.txt)"
fi

{
  echo "input_paths:"
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"
  echo "  - ['in/net.v', 'in/ref.v.boxes']"
  echo "verilog_design1_top: '$top'"
  echo "verilog_design2_top: '$top'"
  echo "liberty_files: [$(sed 's/ \+/, /g' <<< "$libs")]"
  echo "mode: replace"
  echo "golden_x: $golden_x"
  echo "coarse_cells: true"
  echo "clock: ['clk']"
  echo "hints: ['in/stages']"
  echo "report_json: 'report.json'"
  echo "budget_wall_s: 3600"
} > "$folder/job.yaml"

cd "$folder" || exit 1
eqcheck --config job.yaml > equiv.log 2>&1
rc=$?
tail -5 equiv.log
case $rc in
  0) echo "equivalence $top: proved" ;;
  1) echo "equivalence $top: NOT equivalent, see $folder/equiv.log" ;;
  2) echo "equivalence $top: no answer, see $folder/equiv.log" ;;
  *) echo "equivalence $top: could not run (exit $rc), see $folder/equiv.log" ;;
esac
exit $rc
