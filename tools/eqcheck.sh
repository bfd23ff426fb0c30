#!/usr/bin/env bash
# ============================================================================
# eqcheck.sh : eqcheck of one routed netlist against its RTL
# ============================================================================
#
# Usage: eqcheck.sh TOP SYNTH_DIR NETLIST WORK_DIR
# SYNTH_DIR is an output folder of tools/synth.tcl run with proof.
set -euo pipefail

source "$(dirname "${BASH_SOURCE[0]}")/eqcheck_common.sh"

netlist=$(realpath "$3")
eqcheck_prepare "$1" "$2" "$4"
cp "$ref_dir/$top.v" "$work_dir/in/synth.v"
cp "$netlist" "$work_dir/in/routed.v"
cp -r "$ref_dir/stages" "$work_dir/in/stages"

# ----------------------------------------------------------------------------
# RTL against the synthesized netlist
# ----------------------------------------------------------------------------

eqcheck_reference_job rtl synth.v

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

eqcheck_run rtl layout
