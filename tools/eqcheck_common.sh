# ============================================================================
# eqcheck_common.sh : set-up and run shared by the eqcheck scripts
# ============================================================================
# Sourced, not run. The caller sets -euo pipefail.

: "${SYNTH_LIBS:?SYNTH_LIBS must name the liberty files}"

budget=${EQCHECK_BUDGET:-3600}
threads=${EQCHECK_THREADS:-2}
checker=${EQUIV:-eqcheck}

# ----------------------------------------------------------------------------
# Working folder and reference
# ----------------------------------------------------------------------------

# eqcheck_prepare TOP REF_DIR WORK_DIR
# Sets top, ref_dir, work_dir, libs and golden_x. eqcheck refuses inputs in
# its working folder and paths through links, so the inputs are copied one
# folder below a real folder.
eqcheck_prepare() {
  top=$1
  ref_dir=$(realpath "$2")
  work_dir=$3
  rm -rf "$work_dir"
  mkdir -p "$work_dir/in"
  work_dir=$(realpath "$work_dir")
  cp "$ref_dir/ref/$top.ref.v" "$ref_dir/ref/$top.ref.v.boxes" "$work_dir/in/"

  libs=""
  local lib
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
}

# eqcheck_reference_job NAME NETLIST
# Writes job_NAME.yaml, the reference against in/NETLIST with the stages
# in in/stages as hints.
eqcheck_reference_job() {
  cat > "$work_dir/job_$1.yaml" <<EOF
input_paths:
  - ['in/$top.ref.v', 'in/$top.ref.v.boxes']
  - ['in/$2', 'in/$top.ref.v.boxes']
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
report_json: report_$1.json
log_file: eqcheck_$1.log
EOF
}

# ----------------------------------------------------------------------------
# Proof
# ----------------------------------------------------------------------------

# eqcheck_run NAME...
# Runs the jobs in order and exits. Every job must end with exit 0, and the
# first failure gives the exit code.
eqcheck_run() {
  cd "$work_dir"
  local start job job_status status=0
  start=$(date +%s)
  for job in "$@"; do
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
}
