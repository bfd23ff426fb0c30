[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
depth 48

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top bcy_dacout_env rtl/bcy_pkg.sv rtl/bcy_dacout.sv formal/bcy_dacout_props.sv formal/bcy_dacout_env.sv
hierarchy -top bcy_dacout_env
flatten
cutpoint w:u_dacout.buffer_r
opt_clean
prep -top bcy_dacout_env
stat

[files]
rtl/bcy_pkg.sv              rtl/bcy_pkg.sv
rtl/bcy_dacout.sv           rtl/bcy_dacout.sv
formal/bcy_dacout_props.sv  formal/bcy_dacout_props.sv
formal/bcy_dacout_env.sv    formal/bcy_dacout_env.sv
