#!/usr/bin/env bash
# Equivalence of a routed netlist with its RTL
#
# tools/equiv.sh RUN_DIR TOP NETLIST REFERENCE_DIR THREADS LIBS...
# REFERENCE_DIR holds reference.v, reference.v.boxes and the stages that
# synthesis kept as hints (tools/synth.tcl with a reference folder).

set -euo pipefail

if [ $# -lt 6 ]; then
  echo "usage: $0 RUN_DIR TOP NETLIST REFERENCE_DIR THREADS LIBS..." >&2
  exit 5
fi
run_dir=$1
top=$2
netlist=$3
reference_dir=$4
threads=$5
shift 5

# Stage the inputs one folder below the run folder
# The checker refuses inputs in its own folder and paths through a symbolic
# link, so everything is copied under the real path.
for file in "$netlist" "$reference_dir/reference.v" "$reference_dir/reference.v.boxes"; do
  [ -f "$file" ] || { echo "equiv: $file is missing" >&2; exit 5; }
done
[ -d "$reference_dir/stages" ] || { echo "equiv: $reference_dir/stages is missing" >&2; exit 5; }
rm -rf "$run_dir"
mkdir -p "$run_dir/in"
run_dir=$(realpath "$run_dir")
cp "$netlist" "$run_dir/in/netlist.v"
cp "$reference_dir/reference.v" "$reference_dir/reference.v.boxes" "$run_dir/in/"
cp -r "$reference_dir/stages" "$run_dir/in/stages"

# Write the job
# The netlist is compared from reset, with registers free, because synthesis
# merges and drops registers that the RTL holds.
libs=$(printf "'%s', " "$@")
cat > "$run_dir/job.yaml" <<EOF
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${libs%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
reset: {rst_n: 0}
reset_cycles: 2
hints: ['in/stages']
threads: $threads
budget_wall_s: 3600
report_json: 'report.json'
log_file: 'eqcheck.log'
EOF

# Run it
# Only exit 0 is a proof. 1 is a difference, 2 no answer, 3 to 5 a setup fault.
cd "$run_dir"
status=0
eqcheck --config job.yaml || status=$?
echo "equiv: exit $status"
exit $status
