#!/usr/bin/env bash
# ============================================================================
# eqcheck_base.sh : eqcheck of changed RTL against an earlier netlist
# ============================================================================
#
# Usage: eqcheck_base.sh TOP REF_DIR BASE_DIR WORK_DIR
# REF_DIR and BASE_DIR are output folders of tools/synth.tcl run with proof,
# REF_DIR from the changed RTL and BASE_DIR from the earlier RTL. The
# reference of the changed RTL is proved against the netlist of the earlier
# one, with the stages of that synthesis as hints.
set -euo pipefail

: "${SYNTH_LIBS:?SYNTH_LIBS must name the liberty files}"

top=$1
ref_dir=$(realpath "$2")
base_dir=$(realpath "$3")
work_dir=$4
budget=${EQCHECK_BUDGET:-3600}
threads=${EQCHECK_THREADS:-2}
checker=${EQUIV:-eqcheck}

# eqcheck refuses inputs in its working folder and paths through links
rm -rf "$work_dir"
mkdir -p "$work_dir/in"
work_dir=$(realpath "$work_dir")
cp "$ref_dir/ref/$top.ref.v" "$ref_dir/ref/$top.ref.v.boxes" "$work_dir/in/"
cp "$base_dir/$top.v" "$work_dir/in/base.v"
cp -r "$base_dir/stages" "$work_dir/in/stages"

libs=""
for lib in $SYNTH_LIBS; do
  libs="$libs${libs:+, }'$lib'"
done

# Same rule for an x in the reference as tools/eqcheck.sh
golden_x=free
if [ "${EQCHECK_GOLDEN_X:-}" != free ] &&
   grep -Eq '^(x|z|undriven|full_case|parallel_case) ' "$ref_dir/ref/$top.findings"; then
  golden_x=dont_care
fi

cat > "$work_dir/job_base.yaml" <<JOB
input_paths:
  - ['in/$top.ref.v', 'in/$top.ref.v.boxes']
  - ['in/base.v', 'in/$top.ref.v.boxes']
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
report_json: report_base.json
log_file: eqcheck_base.log
JOB

cd "$work_dir"
start=$(date +%s)
set +e
"$checker" --config job_base.yaml > verdict_base.txt 2>&1
status=$?
set -e
echo "base: $(grep -h 'Verdict' verdict_base.txt || tail -n 1 verdict_base.txt)"
echo $(( $(date +%s) - start )) > seconds
echo "$golden_x" > golden_x
echo "$status" > status
exit "$status"
