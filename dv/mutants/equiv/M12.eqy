[gold]
read_slang {gold}/rtl/cty_pkg.sv {gold}/rtl/cty_regress_pkg.sv {gold}/rtl/cty_gated_reg.sv {gold}/rtl/cty_regress_mul.sv {gold}/rtl/cty_regress_div.sv {gold}/rtl/cty_regress_alu.sv --top cty_regress_alu
prep -top cty_regress_alu

[gate]
read_slang {gate}/rtl/cty_pkg.sv {gate}/rtl/cty_regress_pkg.sv {gate}/rtl/cty_gated_reg.sv {gate}/rtl/cty_regress_mul.sv {gate}/rtl/cty_regress_div.sv {gate}/rtl/cty_regress_alu.sv --top cty_regress_alu
prep -top cty_regress_alu

[strategy sat]
use sat
depth 5
