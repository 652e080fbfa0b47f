[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang --no-proc --top cty_regs_formal cty_pkg.sv cty_gated_reg.sv cty_regs.sv cty_regs_formal.sv
proc -norom
prep -top cty_regs_formal

[files]
rtl/cty_pkg.sv
rtl/cty_gated_reg.sv
rtl/cty_regs.sv
dv/formal/cty_regs_formal.sv
