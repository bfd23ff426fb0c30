# ============================================================================
# bcy_fb.sby : fault and result queue order
# ============================================================================

[tasks]
fault
result

[options]
fault: mode prove
fault: depth 4
result: mode bmc
result: depth 10

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top bcy_fb_env rtl/bcy_pkg.sv rtl/bcy_ram_1r1w.sv rtl/bcy_fifo.sv rtl/bcy_fb_result.sv rtl/bcy_fb.sv formal/bcy_ram_view.sv formal/bcy_fb_props.sv formal/bcy_fb_env.sv
prep -flatten -top bcy_fb_env
fault: chformal -remove c:*.a_result_* c:*.m_result_*
result: chformal -remove c:*.a_fault_* c:*.m_fault_* c:*.h_fault_*

[files]
rtl/bcy_pkg.sv          rtl/bcy_pkg.sv
rtl/bcy_ram_1r1w.sv     rtl/bcy_ram_1r1w.sv
rtl/bcy_fifo.sv         rtl/bcy_fifo.sv
rtl/bcy_fb_result.sv    rtl/bcy_fb_result.sv
rtl/bcy_fb.sv           rtl/bcy_fb.sv
formal/bcy_fb_props.sv  formal/bcy_fb_props.sv
formal/bcy_ram_view.sv  formal/bcy_ram_view.sv
formal/bcy_fb_env.sv    formal/bcy_fb_env.sv
