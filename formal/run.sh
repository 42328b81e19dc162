#!/bin/bash
# Run every proof folder's own run.sh; fail if any proof fails or is undecided
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
build=${FORMAL_BUILD:-$root/build/formal}
status=0
found=0
for script in "$root"/formal/*/run.sh; do
  [ -e "$script" ] || continue
  name=$(basename "$(dirname "$script")")
  found=1
  echo "formal: $name"
  if ! bash "$script" "$build/$name"; then
    echo "formal: $name FAILED"
    status=1
  fi
done
if [ "$found" -eq 0 ]; then
  echo "formal: no proof folders found"
  exit 1
fi
[ "$status" -eq 0 ] && echo "formal: all proofs passed"
exit $status
