#!/usr/bin/env bash
# Equivalence of a mutated RTL copy with the original
#
# tools/mutant_equiv.sh RUN_DIR TOP GOLDEN CANDIDATE THREADS BUDGET_S
# GOLDEN holds Yosys's word cells and CANDIDATE its gate cells, both
# flattened. The two are compared from reset with registers free, so a
# register may hold other values in the two copies as long as the ports
# agree. BUDGET_S is the proof's time limit in seconds, which becomes the
# checker's own wall budget, so that it gives up no earlier than the caller.

set -euo pipefail

if [ $# -ne 6 ]; then
  echo "usage: $0 RUN_DIR TOP GOLDEN CANDIDATE THREADS BUDGET_S" >&2
  exit 5
fi
run_dir=$1
top=$2
golden=$3
candidate=$4
threads=$5
budget=$6
case "$budget" in
  ""|*[!0-9]*) echo "mutant_equiv: budget $budget is not a whole number of seconds" >&2; exit 5 ;;
esac

# Stage the inputs one folder below the run folder
for file in "$golden" "$candidate"; do
  [ -f "$file" ] || { echo "mutant_equiv: $file is missing" >&2; exit 5; }
done
rm -rf "$run_dir"
mkdir -p "$run_dir/in"
run_dir=$(realpath "$run_dir")
cp "$golden" "$run_dir/in/golden.v"
cp "$candidate" "$run_dir/in/candidate.v"

# Write the job
cat > "$run_dir/job.yaml" <<JOB
input_paths: ['in/golden.v', 'in/candidate.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
mode: reset
coarse_cells: true
fine_cells: both
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
threads: $threads
budget_wall_s: $budget
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

# Run it
# Only exit 0 is a proof. 1 is a difference, 2 no answer, 3 to 5 a setup fault.
cd "$run_dir"
status=0
eqcheck --config job.yaml || status=$?
grep -h 'Verdict:' eqcheck.log | tail -1 || true
echo "mutant_equiv: exit $status"
exit $status
