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
bmc_proven=0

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
        if [ "$result" = "PASS" ]; then verdict=PASS; proven=1; bmc_proven=1; else verdict=FAIL; fi ;;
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

# Planted early splice, a deliberate test bug in a copy of the harness. The
# packer model lets a segment leave with the cell popped in the same cycle,
# so the segment's last link is given with its splice, and a dequeue can
# read that link while it still waits in its slot. The copy must fail a link
# property within the depth of the bmc task, which must have passed first.
plant=early_splice
plant_dir="$build/plant_$plant"
echo "$name: running plant $plant"
rm -rf "$plant_dir" "$plant_dir.log"
mkdir -p "$plant_dir/src"
start=$SECONDS
sed 's/^      !pop_taken\[splice_lane\];$/      1'"'"'b1;/' ats_formal_bm.sv > "$plant_dir/src/ats_formal_bm.sv"
changed=$(diff ats_formal_bm.sv "$plant_dir/src/ats_formal_bm.sv" | grep -c '^>')
root=$(cd ../.. && pwd)
# The trace conversion of sby stops on this model, so no trace is written,
# and the failed output is named from the model's witness map
sed -e 's/^\[options\]$/[options]\naigsmt none/' \
    -e "s#^\.\./\.\./#$root/#" \
    -e "s#^ats_formal_bm.sv\$#$plant_dir/src/ats_formal_bm.sv#" bm.sby > "$plant_dir/plant.sby"
timeout "${FORMAL_TIMEOUT:-1800}" sby -f -d "$plant_dir/run" "$plant_dir/plant.sby" bmc > "$plant_dir.log" 2>&1
result=$(awk '{print $1}' "$plant_dir/run/status" 2>/dev/null)
result=${result:-TIMEOUT}
output=$(sed -n 's/.*Output \([0-9]*\) of miter .* was asserted in frame \([0-9]*\).*/\1 \2/p' "$plant_dir.log" | head -1)
failed=""
if [ -n "$output" ]; then
  failed=$(python3 -c 'import json, sys
names = json.load(open(sys.argv[1]))["asserts"]
print(names[int(sys.argv[2])][-1].lstrip("\\"))' "$plant_dir/run/model/design_aiger.ywa" "${output% *}" 2>/dev/null)
fi
case $failed in
  *a_splice_linked|*a_no_relink|*a_link_landed) caught=1 ;;
  *) caught=0 ;;
esac
if [ "$changed" = 1 ] && [ "$bmc_proven" = 1 ] && [ "$result" = "FAIL" ] && [ "$caught" = 1 ]; then
  echo "$name: plant $plant caught by $failed in frame ${output#* } (sby $result, $((SECONDS - start)) s)"
else
  echo "$name: plant $plant FAIL, not caught (lines changed $changed, bmc passed $bmc_proven, sby $result, failed ${failed:-none}, $((SECONDS - start)) s)"
  tail -20 "$plant_dir.log"
  status=1
fi
exit $status
