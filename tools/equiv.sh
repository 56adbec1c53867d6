#!/bin/bash
set -euo pipefail

usage="tools/equiv.sh -top T -files LIST -netlist NET.v -stages DIR -out DIR [-lib FILE ..] [-include DIR ..] [-param NAME=VALUE ..] [-threads N] [-budget SECONDS]"
top=
file_list=
netlist=
stages=
out=
libs=()
includes=()
params=()
threads=4
budget=3600

while [ $# -gt 0 ]; do
  [ $# -ge 2 ] || { echo "equiv: $1 has no value" >&2; echo "$usage" >&2; exit 2; }
  case $1 in
    -top) top=$2 ;;
    -files) file_list=$2 ;;
    -netlist) netlist=$2 ;;
    -stages) stages=$2 ;;
    -out) out=$2 ;;
    -lib) libs+=("$2") ;;
    -include) includes+=("$2") ;;
    -param) params+=("$2") ;;
    -threads) threads=$2 ;;
    -budget) budget=$2 ;;
    *) echo "equiv: unknown word $1" >&2; echo "$usage" >&2; exit 2 ;;
  esac
  shift 2
done
for name in top file_list netlist stages out; do
  [ -n "${!name}" ] || { echo "equiv: $name is missing" >&2; echo "$usage" >&2; exit 2; }
done
for file in "$file_list" "$netlist" "${libs[@]}"; do
  [ -f "$file" ] || { echo "equiv: $file is missing" >&2; exit 1; }
done
[ -f "$stages/hints.lec" ] || [ -d "$stages" ] || { echo "equiv: $stages is missing" >&2; exit 1; }

# INPUTS ONE FOLDER BELOW
# The checker refuses inputs in its working folder and paths through links, so everything it reads
# is copied under in/ of a real folder.
rm -rf "$out"
mkdir -p "$out/in"
out=$(realpath "$out")
cp "$netlist" "$out/in/net.v"
cp -r "$stages" "$out/in/stages"
lib_list=
for lib in "${libs[@]}"; do
  lib_list="$lib_list${lib_list:+, }'$(realpath "$lib")'"
done

# REFERENCE
ref_words=(--top "$top" -f "$file_list" -o "$out/in/ref.v" --findings "$out/in/findings.txt" --threads "$threads")
for lib in "${libs[@]}"; do
  ref_words+=(--lib "$lib")
done
for folder in "${includes[@]}"; do
  ref_words+=(-I "$folder")
done
for param in "${params[@]}"; do
  ref_words+=(-G "$param")
done
if ! gatesyn ref "${ref_words[@]}" > "$out/ref.log" 2>&1; then
  tail -n 20 "$out/ref.log"
  echo "equiv: no reference for $top (log $out/ref.log)" >&2
  exit 1
fi
[ -f "$out/in/ref.v.boxes" ] || touch "$out/in/ref.v.boxes"

# An x in the reference (an undriven net or a read past the end of an array) may take any value
# in the netlist. The pass then says less, so the findings that call for it are printed.
golden_x=free
if grep -qE '^(x|undriven|full_case|parallel_case)\b' "$out/in/findings.txt" 2> /dev/null; then
  golden_x=dont_care
  echo "equiv: $top reference holds x, checked with golden_x dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case)\b' "$out/in/findings.txt" | head -n 10 | sed -e 's/^/  /'
fi

# A unit of logic alone has no clock input, and naming one is refused.
clock_line="clock: ['clk']"
if ! grep -qE '^\s*input\s+clk\s*;' "$out/in/ref.v"; then
  clock_line=
fi

# JOB
cat > "$out/job.yaml" << EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: $golden_x
coarse_cells: true
$clock_line
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
threads: $threads
budget_wall_s: $budget
EOF

cd "$out"
set +e
eqcheck --config job.yaml > run.log 2>&1
code=$?
set -e
echo "$code" > exit_code
tail -n 5 run.log
exit "$code"
