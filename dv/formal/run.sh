#!/bin/bash
# Usage: dv/formal/run.sh PROOF, from the repository root, with BUILD and FORMAL_TIMEOUT
# taken from the environment.

proof=$1
build=${BUILD:-build}
limit=${FORMAL_TIMEOUT:-600}
file=dv/formal/$proof/$proof.sby
dir=$build/formal/$proof
result_file=$build/formal/$proof.result

mkdir -p "$build/formal"
rm -f "$result_file"

# Mode and depth as the proof file states them
option() {
  awk -v key="$1" '/^\[/ {inside = ($0 == "[options]"); next} inside && $1 == key {print $2; exit}' "$file"
}

mode=$(option mode)
depth=$(option depth)
mode=${mode:-bmc}
depth=${depth:-20}

# PDR takes no depth
engine=$(awk '/^\[/ {inside = ($0 == "[engines]"); next} inside && NF {print; exit}' "$file")
case "$engine" in *pdr*) depth=none ;; esac

start=$SECONDS
note=
if [ ! -f "$file" ]; then
  result=ERROR
  note="$file is missing"
else
  timeout -k 10 "$limit" sby -f -d "$dir" "$file" > "$build/formal/$proof.log" 2>&1
  code=$?
  note="log $dir/logfile.txt"
  if [ $code = 124 ] || [ $code = 137 ]; then
    result=TIMEOUT
    note="stopped after $limit s"
  else
    # sby ends its log with DONE (STATUS, rc=N). Anything else is an error.
    result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=[0-9]*).*/\1/p' "$dir/logfile.txt" 2>/dev/null | tail -n 1)
    if [ -z "$result" ]; then
      result=ERROR
      note="no result, log $build/formal/$proof.log"
    elif [ "$result" = PASS ] && [ $code != 0 ]; then
      result=ERROR
    fi
  fi
fi

[ "$result" = PASS ] && note=
seconds=$((SECONDS - start))
echo "$result" > "$result_file"
printf '%-11s %-22s %-6s depth %-4s %4d s%s\n' "$result" "$proof" "$mode" "$depth" "$seconds" "${note:+  ($note)}"
[ "$result" = PASS ]
