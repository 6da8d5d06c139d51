#!/usr/bin/env bash
# Runs every SymbiYosys task of the .sby files here, FORMAL_JOBS at a time, in
# FORMAL_BUILD, and prints one line per property group. Fails unless every
# task ends in PASS: a failed, undecided, timed-out or missing task fails.
set -u
here="$(cd "$(dirname "$0")" && pwd)"
export FORMAL_BUILD="${FORMAL_BUILD:-$here/../../../build/formal}"
# Yosys' abc can hang with a long TMPDIR.
export TMPDIR=/tmp
mkdir -p "$FORMAL_BUILD" || exit 1
cd "$here" || exit 1

list_tasks() {
  for file in *.sby; do
    for task in $(sby --dumptasks "$file"); do echo "$file $task"; done
  done
}

start=$(date +%s)
list_tasks | xargs -P "${FORMAL_JOBS:-2}" -n 2 sh -c \
  'dir="$FORMAL_BUILD/${0%.sby}_$1"; rm -rf "$dir"; sby -d "$dir" "$0" "$1" >"$dir.log" 2>&1'

failed=0
for file in *.sby; do
  group="${file%.sby}"
  verdict=PASS
  results=""
  tasks=$(sby --dumptasks "$file")
  [ -n "$tasks" ] || verdict=FAIL
  for task in $tasks; do
    result=$(cut -d' ' -f1 "$FORMAL_BUILD/${group}_$task/status" 2>/dev/null)
    [ "$result" = PASS ] || verdict=FAIL
    results="$results $task=${result:-MISSING}"
  done
  [ "$verdict" = PASS ] || failed=$((failed + 1))
  echo "${group#arbor_dwt_}: $verdict$results"
done
echo "formal: $failed group(s) failed, $(($(date +%s) - start)) s"
[ "$failed" -eq 0 ]
