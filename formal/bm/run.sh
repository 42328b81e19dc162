#!/bin/bash
# VOQ buffer manager ownership and order proofs
set -u
here=$(cd "$(dirname "$0")" && pwd)
name=$(basename "$here")
build=${1:-$here/../../build/formal/$name}
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$here" || exit 1
status=0

# Tasks listed in known.txt fail as known issues and do not fail the run
known_reason() {
  [ -f known.txt ] && awk -v task="$1" '$1 == task { $1 = ""; sub(/^ /, ""); print }' known.txt
}

for sby_file in *.sby; do
  proven=0
  tasks=$(sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^$/d;p}' "$sby_file" | awk '{print $1}')
  for task in $tasks; do
    echo "$name: running $task"
    rm -rf "${build:?}/$task"
    start=$SECONDS
    timeout "${FORMAL_TIMEOUT:-1800}" sby -f -d "$build/$task" "$sby_file" "$task" > "$build/$task.log" 2>&1
    result=$(awk '{print $1}' "$build/$task/status" 2>/dev/null)
    result=${result:-TIMEOUT}
    # A reach task passes when its target fails within the depth at which
    # every other assertion has just been proven.
    case $task in
      reach_*)
        if [ "$proven" = 1 ] && [ "$result" = "FAIL" ]; then
          verdict=PASS
        else
          verdict=FAIL
        fi ;;
      *)
        if [ "$result" = "PASS" ]; then verdict=PASS; proven=1; else verdict=FAIL; fi ;;
    esac
    reason=$(known_reason "$task")
    if [ "$verdict" != "PASS" ] && [ -n "$reason" ]; then
      echo "$name: $task FAIL, known issue: $reason (sby $result, $((SECONDS - start)) s)"
      continue
    fi
    echo "$name: $task $verdict (sby $result, $((SECONDS - start)) s)"
    if [ "$verdict" != "PASS" ]; then
      tail -20 "$build/$task.log"
      status=1
    fi
  done
done
exit $status
