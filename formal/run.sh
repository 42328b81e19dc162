#!/bin/bash
# Formal proofs
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}

# Limit each proof and each folder, so that a stalled proof fails as
# undecided instead of holding up CI
export FORMAL_TIMEOUT=${FORMAL_TIMEOUT:-600}
folder_limit=${FORMAL_FOLDER_TIMEOUT:-1800}
status=0
found=0
start=$SECONDS

# Run every proof folder's own script
for script in "$root"/formal/*/run.sh; do
  [ -e "$script" ] || continue
  name=$(basename "$(dirname "$script")")
  found=1
  echo "formal: $name"
  begin=$SECONDS
  timeout "$folder_limit" bash "$script" "$build/$name"
  result=$?
  if [ "$result" -eq 124 ]; then
    echo "formal: $name stopped after $folder_limit s, so its remaining proofs are undecided"
  fi
  if [ "$result" -ne 0 ]; then
    echo "formal: $name FAILED ($((SECONDS - begin)) s)"
    status=1
  else
    echo "formal: $name passed ($((SECONDS - begin)) s)"
  fi
done
if [ "$found" -eq 0 ]; then
  echo "formal: no proof folders found"
  exit 1
fi
[ "$status" -eq 0 ] && echo "formal: all proofs passed ($((SECONDS - start)) s)"
exit $status
