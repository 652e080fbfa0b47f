[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --no-proc --blackboxed-module cty_crc16 --top cty_stamp_formal cty_pkg.sv cty_gated_reg.sv cty_crc16.sv cty_rxparse.sv cty_stamp.sv cty_stamp_formal.sv
cutpoint -blackbox
proc -norom
prep -top cty_stamp_formal

[files]
rtl/cty_pkg.sv
rtl/cty_gated_reg.sv
rtl/cty_crc16.sv
rtl/cty_rxparse.sv
rtl/cty_stamp.sv
dv/formal/cty_stamp_formal.sv
