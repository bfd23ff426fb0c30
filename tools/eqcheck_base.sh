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

source "$(dirname "${BASH_SOURCE[0]}")/eqcheck_common.sh"

base_dir=$(realpath "$3")
eqcheck_prepare "$1" "$2" "$4"
cp "$base_dir/$top.v" "$work_dir/in/base.v"
cp -r "$base_dir/stages" "$work_dir/in/stages"

eqcheck_reference_job base base.v
eqcheck_run base
