#!/bin/bash
# Credit scheduler compare tree and prefix adder proofs
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../../build/formal/credit_trees}
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$here" || exit 1
failed=0

# Prove each tree equal to its plain form
for task in compare_tree prefix_adder; do
  echo "credit_trees: proving $task"
  rm -rf "${build:?}/$task"
  begin=$SECONDS
  timeout "${FORMAL_TIMEOUT:-600}" sby -f -d "$build/$task" credit_trees.sby "$task" > "$build/$task.log" 2>&1
  verdict=$(awk '{print $1}' "$build/$task/status" 2>/dev/null)
  echo "credit_trees: $task ${verdict:-UNDECIDED} ($((SECONDS - begin)) s)"
  if [ "$verdict" != PASS ]; then
    tail -20 "$build/$task.log"
    failed=1
  fi
done
exit $failed
