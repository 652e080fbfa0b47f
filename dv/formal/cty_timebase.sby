[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang --no-proc --top cty_timebase_formal cty_pkg.sv cty_gated_reg.sv cty_timebase_cmp.sv cty_timebase.sv cty_timebase_formal.sv
proc -norom
prep -top cty_timebase_formal

[files]
rtl/cty_pkg.sv
rtl/cty_gated_reg.sv
rtl/cty_timebase_cmp.sv
rtl/cty_timebase.sv
dv/formal/cty_timebase_formal.sv
