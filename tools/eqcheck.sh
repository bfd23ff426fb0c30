#!/usr/bin/env bash
# ============================================================================
# eqcheck.sh : eqcheck of one routed netlist against its RTL
# ============================================================================
#
# Usage: eqcheck.sh TOP SYNTH_DIR NETLIST WORK_DIR
# SYNTH_DIR is an output folder of tools/synth.tcl run with proof.
set -euo pipefail

: "${SYNTH_LIBS:?SYNTH_LIBS must name the liberty files}"

top=$1
synth_dir=$(realpath "$2")
netlist=$(realpath "$3")
work_dir=$4
budget=${EQCHECK_BUDGET:-3600}
threads=${EQCHECK_THREADS:-2}
checker=${EQUIV:-eqcheck}

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real folder.
rm -rf "$work_dir"
mkdir -p "$work_dir/in"
work_dir=$(realpath "$work_dir")
cp "$synth_dir/ref/$top.ref.v" "$synth_dir/ref/$top.ref.v.boxes" "$work_dir/in/"
cp "$synth_dir/$top.v" "$work_dir/in/synth.v"
cp "$netlist" "$work_dir/in/routed.v"
cp -r "$synth_dir/stages" "$work_dir/in/stages"

libs=""
for lib in $SYNTH_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done

# An x in the reference (a read past the end of an array, a parallel or
# full case) leaves the netlist free there; otherwise the netlist must
# agree whatever the x holds, which it cannot where the x reaches a
# register. EQCHECK_GOLDEN_X=free keeps free for a unit whose x cannot.
golden_x=free
if [ "${EQCHECK_GOLDEN_X:-}" != free ] &&
   grep -Eq '^(x|z|undriven|full_case|parallel_case) ' "$synth_dir/ref/$top.findings"; then
  golden_x=dont_care
fi

# ----------------------------------------------------------------------------
# RTL against the synthesized netlist
# ----------------------------------------------------------------------------

cat > "$work_dir/job_rtl.yaml" <<EOF
input_paths:
  - ['in/$top.ref.v', 'in/$top.ref.v.boxes']
  - ['in/synth.v', 'in/$top.ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: report_rtl.json
log_file: eqcheck_rtl.log
EOF

# ----------------------------------------------------------------------------
# Synthesized netlist against the routed one
# ----------------------------------------------------------------------------

# Layout renames and merges no register, so they are paired one to one.
cat > "$work_dir/job_layout.yaml" <<EOF
input_paths:
  - ['in/synth.v']
  - ['in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
registers: paired
clock: ['i_clk']
threads: $threads
budget_wall_s: $budget
report_json: report_layout.json
log_file: eqcheck_layout.log
EOF

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------

# Both jobs must end with exit 0; the first failure gives the exit code.
cd "$work_dir"
start=$(date +%s)
status=0
for job in rtl layout; do
  set +e
  "$checker" --config "job_$job.yaml" > "verdict_$job.txt" 2>&1
  job_status=$?
  set -e
  echo "$job: $(grep -h 'Verdict' "verdict_$job.txt" || tail -n 1 "verdict_$job.txt")"
  if [ "$job_status" -ne 0 ]; then
    status=$job_status
    break
  fi
done
echo $(( $(date +%s) - start )) > seconds
echo "$golden_x" > golden_x
echo "$status" > status
exit "$status"
