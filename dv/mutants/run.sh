#!/usr/bin/env bash
set -euo pipefail

id=${1:?usage: run.sh MUTANT_ID}
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-build}
case $build in /*) ;; *) build=$root/$build ;; esac
out=$build/mutants/$id
copy=$out/repo

row=$(awk -F'\t' -v id="$id" '$1 == id' "$root/dv/mutants/mutants.tsv")
if [ -z "$row" ]; then
  echo "$id is not in dv/mutants/mutants.tsv" >&2
  exit 1
fi
IFS=$'\t' read -r _ unit _ file line old new test <<<"$row"

finish() {
  echo "$1" >"$out/status"
  printf '%-11s %s %s %s:%s%s\n' "$1" "$id" "$unit" "$file" "$line" "${2:+ ($2)}"
  exit 0
}

rm -rf "$out"
mkdir -p "$copy"

# CATCHING TEST AND ITS CLEAN RUN
if [ -z "$test" ] || [ "$test" = - ]; then
  finish NO-TEST "no catching test in the table"
fi
run=$(env -u MAKEFLAGS -u MAKELEVEL make -s --no-print-directory -C "$root" test-ids ONLY="$test")
if [ -z "$run" ]; then
  finish NO-TEST "$test is not in dv/unit/tests.list"
fi
if [ "$(cat "$build/test/$run/status" 2>/dev/null)" != PASS ]; then
  finish NO-BASELINE "$test does not pass on the unchanged design"
fi

# MUTATED COPY
tar -C "$root" --exclude=./build --exclude=./.git -cf - . | tar -C "$copy" -xf -
current=$(sed -n "${line}p" "$copy/$file" 2>/dev/null | sed 's/^ *//; s/ *$//')
if [ "$current" != "$old" ]; then
  finish LINE-GONE "line $line no longer holds the old text"
fi
NEW=$new awk -v n="$line" 'NR == n {match($0, /^ */); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]} {print}' \
  "$copy/$file" >"$out/mutated.v"
mv "$out/mutated.v" "$copy/$file"

# PROVED EQUIVALENT
# A row listed in equivalent.tsv is judged by an equivalence proof of its module
# against the unchanged one, never by a test. Unknown bits (an out-of-range read)
# are taken as zero, which is how the simulator resolves an unknown condition.
# Only ports and register outputs are matched, so a mutant that changes a
# combinational variable only where nothing reads it is judged by what it drives.
if awk -F'\t' -v id="$id" '$1 == id {found = 1} END {exit !found}' "$root/dv/mutants/equivalent.tsv"; then
  module=$(basename "$file" .v)
  design() {
    echo "read_verilog -I $root/rtl/include -I $root/rtl/common $1"
    echo "prep -top $module"
    echo "setundef -zero"
    echo "opt_clean -purge"
    echo "rename -hide w:* x:* %d c:* %co:+[Q] w:* %i %d"
  }
  cat >"$out/proof.eqy" <<EOF
[gold]
$(design "$root/$file")

[gate]
$(design "$copy/$file")

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
EOF
  if (cd "$out" && timeout 900 eqy -f proof.eqy >proof.log 2>&1); then
    finish EQUIVALENT "proved by eqy"
  fi
  finish NOT-PROVED "log ${out#"$root"/}/proof.log"
fi

# The copy gets a make of its own, not the jobserver of the caller.
env -u MAKEFLAGS -u MAKELEVEL make -C "$copy" test ONLY="$test" >"$out/test.log" 2>&1 || true
case $(cat "$copy/build/test/$run/status" 2>/dev/null) in
  PASS) finish SURVIVED "$test" ;;
  FAIL) finish KILLED "$test" ;;
  BUILD-ERROR) finish BUILD-ERROR "log ${copy#"$root"/}/build/test/$run/build.log" ;;
  TIMEOUT) finish TIMEOUT "$test ran out of time" ;;
  *) finish NO-RESULT "log ${out#"$root"/}/test.log" ;;
esac
