[options]
mode prove
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang --no-proc --top cty_flood_formal cty_pkg.sv cty_gated_reg.sv cty_flood.sv cty_flood_formal.sv
proc -norom
prep -top cty_flood_formal

[files]
rtl/cty_pkg.sv
rtl/cty_gated_reg.sv
rtl/cty_flood.sv
dv/formal/cty_flood_formal.sv
