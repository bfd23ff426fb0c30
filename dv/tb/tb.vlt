// ============================================================================
// tb.vlt : Verilator lint waivers of the testbench
// ============================================================================

`verilator_config

// Monitors and models keep their own bookkeeping in blocking assignments at
// the clock edge; only the pins they drive use nonblocking assignments
lint_off -rule BLKSEQ -file "*dv/tb/tb*"

// Covergroups get members from the linter itself that the testbench never reads
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb*" -match "*'__Vint'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb*" -match "*'option'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb*" -match "*'type_option'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb*" -match "*'covered_bins'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb*" -match "*'total_bins'*"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb*" -match "*'name'*"

// Pulse edges wait for delays computed from the case
lint_off -rule ZERODLY -file "*dv/tb/tb_det_driver.sv"

// The linter declares each covergroup sample argument a second time as a
// member of the covergroup
lint_off -rule VARHIDDEN -file "*dv/tb/tb*" -match "*'stall_cycles'*"
lint_off -rule VARHIDDEN -file "*dv/tb/tb*" -match "*'locate_corner'*"
lint_off -rule VARHIDDEN -file "*dv/tb/tb*" -match "*'junction_contention'*"
lint_off -rule VARHIDDEN -file "*dv/tb/tb*" -match "*'gate_event'*"
lint_off -rule VARHIDDEN -file "*dv/tb/tb*" -match "*'record_kind'*"
lint_off -rule VARHIDDEN -file "*dv/tb/tb*" -match "*'record_code'*"
lint_off -rule VARHIDDEN -file "*dv/tb/tb*" -match "*'moving_lanes'*"
lint_off -rule VARHIDDEN -file "*dv/tb/tb*" -match "*'depth_seen'*"

// Monitors and models read only the fields they check from records, table
// words and commands
lint_off -rule UNUSEDSIGNAL -file "*dv/tb/tb*" -match "Bits of*"
