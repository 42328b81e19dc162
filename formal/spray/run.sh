#!/bin/bash
# Spray allocator and plane queue proofs
set -u
here=$(cd "$(dirname "$0")" && pwd)
build=${1:-$here/../../build/formal/spray}
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$here" || exit 1
status=0
for task in rr_4x4 rr_2x8 bound_4x2 bound_8x4; do
  echo "spray: proving $task"
  rm -rf "$build/$task"
  timeout "${FORMAL_TIMEOUT:-600}" sby -f -d "$build/$task" spray.sby "$task" > "$build/$task.log" 2>&1
  result=$(cat "$build/$task/status" 2>/dev/null | awk '{print $1}')
  echo "spray: $task $result"
  if [ "$result" != "PASS" ]; then
    tail -20 "$build/$task.log"
    status=1
  fi
done
exit $status
