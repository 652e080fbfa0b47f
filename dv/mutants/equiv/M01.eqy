[gold]
read_slang {gold}/rtl/cty_pkg.sv {gold}/rtl/cty_timebase_cmp.sv {gold}/rtl/cty_timebase.sv --top cty_timebase
prep -top cty_timebase

[gate]
read_slang {gate}/rtl/cty_pkg.sv {gate}/rtl/cty_timebase_cmp.sv {gate}/rtl/cty_timebase.sv --top cty_timebase
prep -top cty_timebase

[strategy sat]
use sat
depth 5
