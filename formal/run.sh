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

# Check that every reach task runs at the depth of its bmc task. A reach
# target found only beyond that depth would show a release, a refill or a
# grant that the bounded proof never checked.
depth_check=$(python3 - "$root"/formal/*/*.sby <<'EOF'
import re, sys
status = 0
for path in sys.argv[1:]:
    text = open(path).read()
    tasks = re.search(r"^\[tasks\]\n(.*?)(?=^\[|\Z)", text, re.M | re.S)
    names = [line.split()[0] for line in tasks.group(1).splitlines() if line.strip()] if tasks else []
    options = re.search(r"^\[options\]\n(.*?)(?=^\[|\Z)", text, re.M | re.S)
    lines = options.group(1).splitlines() if options else []

    # Find the depth one task runs at, the last line that applies winning
    def depth(task):
        found = None
        for line in lines:
            match = re.match(r"^\s*(?:(\S+):\s*)?depth\s+(\d+)\s*$", line)
            if not match:
                continue
            selector = match.group(1)
            if selector is None:
                found = int(match.group(2))
                continue
            for item in selector.split(","):
                negated = item.startswith("~")
                item = item.lstrip("~")
                if (task == item) != negated:
                    found = int(match.group(2))
        return found

    if "bmc" not in names:
        continue
    for task in names:
        if task.startswith("reach_") and depth(task) != depth("bmc"):
            print(f"{path.split('/formal/')[-1]}: {task} runs at depth {depth(task)}, "
                  f"bmc at {depth('bmc')}")
            status = 1
sys.exit(status)
EOF
)
if [ $? -ne 0 ]; then
  echo "formal: reach tasks at a depth other than their bmc task's:"
  echo "$depth_check" | sed 's/^/  /'
  status=1
fi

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
