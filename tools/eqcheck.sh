#!/usr/bin/env bash
# ============================================================================
# eqcheck.sh : eqcheck of RTL against a routed or earlier netlist
# ============================================================================
#
# Usage: eqcheck.sh routed TOP SYNTH_DIR NETLIST WORK_DIR
#        eqcheck.sh base TOP REF_DIR BASE_DIR WORK_DIR
# The folders are output folders of tools/synth.tcl run with proof. BASE_DIR
# holds the synthesis of an earlier RTL, whose netlist and stages take the
# place of those of REF_DIR.
set -euo pipefail

: "${SYNTH_LIBS:?SYNTH_LIBS must name the liberty files}"

proof=$1
top=$2
ref_dir=$(realpath "$3")
case "$proof" in
  routed)
    netlist_dir=$ref_dir
    routed=$(realpath "$4")
    ref_job=rtl
    netlist=synth.v
    ;;
  base)
    netlist_dir=$(realpath "$4")
    ref_job=base
    netlist=base.v
    ;;
  *)
    echo "eqcheck.sh: the first argument must be routed or base, not '$proof'" >&2
    exit 2
    ;;
esac
work_dir=$5

budget=${EQCHECK_BUDGET:-3600}
threads=${EQCHECK_THREADS:-2}
checker=${EQUIV:-eqcheck}

# ----------------------------------------------------------------------------
# Working folder and inputs
# ----------------------------------------------------------------------------

# eqcheck refuses inputs in its working folder and paths through links, so
# the inputs are copied one folder below a real folder.
rm -rf "$work_dir"
mkdir -p "$work_dir/in"
work_dir=$(realpath "$work_dir")
cp "$ref_dir/ref/$top.ref.v" "$ref_dir/ref/$top.ref.v.boxes" "$work_dir/in/"
cp "$netlist_dir/$top.v" "$work_dir/in/$netlist"
cp -r "$netlist_dir/stages" "$work_dir/in/stages"
if [ "$proof" = routed ]; then
  cp "$routed" "$work_dir/in/routed.v"
fi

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
   grep -Eq '^(x|z|undriven|full_case|parallel_case) ' "$ref_dir/ref/$top.findings"; then
  golden_x=dont_care
fi

# The camera unit has a second clock. eqcheck takes several clocks only
# with its control rule off, which leaves glitches and crossings unchecked,
# so the FIFO crossing rests on its formal job and the constraints.
clocks="'i_clk'"
two_clocks=false
if grep -Eq '^\s*input\s+i_cam_clk\s*;' "$ref_dir/ref/$top.ref.v"; then
  clocks="'i_clk', 'i_cam_clk'"
  two_clocks=true
fi

# ----------------------------------------------------------------------------
# Reference against the synthesized netlist
# ----------------------------------------------------------------------------

cat > "$work_dir/job_$ref_job.yaml" <<EOF
input_paths:
  - ['in/$top.ref.v', 'in/$top.ref.v.boxes']
  - ['in/$netlist', 'in/$top.ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: [$clocks]
hints: ['in/stages']
threads: $threads
budget_wall_s: $budget
report_json: report_$ref_job.json
log_file: eqcheck_$ref_job.log
EOF
jobs=("$ref_job")

# ----------------------------------------------------------------------------
# Synthesized netlist against the routed one
# ----------------------------------------------------------------------------

# Layout renames and merges no register, so they are paired one to one.
if [ "$proof" = routed ]; then
  cat > "$work_dir/job_layout.yaml" <<EOF
input_paths:
  - ['in/$netlist']
  - ['in/routed.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
registers: paired
clock: [$clocks]
threads: $threads
budget_wall_s: $budget
report_json: report_layout.json
log_file: eqcheck_layout.log
EOF
  jobs+=(layout)
fi

if [ "$two_clocks" = true ]; then
  for job in "${jobs[@]}"; do
    echo "control_rule: off" >> "$work_dir/job_$job.yaml"
  done
fi

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------

# Every job must end with exit 0, and the first failure gives the exit code
cd "$work_dir"
start=$(date +%s)
status=0
for job in "${jobs[@]}"; do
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
