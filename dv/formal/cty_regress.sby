[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --no-proc --blackboxed-module cty_regress_alu --top cty_regress_formal cty_pkg.sv cty_regress_pkg.sv cty_gated_reg.sv cty_rf.sv cty_regress_mul.sv cty_regress_div.sv cty_regress_alu.sv cty_regress_seq.sv cty_regress.sv cty_regress_formal.sv
cutpoint -blackbox
proc -norom
prep -top cty_regress_formal

[files]
rtl/cty_pkg.sv
rtl/cty_regress_pkg.sv
rtl/cty_gated_reg.sv
rtl/cty_rf.sv
rtl/cty_regress_mul.sv
rtl/cty_regress_div.sv
rtl/cty_regress_alu.sv
rtl/cty_regress_seq.sv
rtl/cty_regress.sv
dv/formal/cty_regress_formal.sv
