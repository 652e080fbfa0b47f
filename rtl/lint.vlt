`verilator_config

// Widths, offsets and sizes in cty_pkg serve the testbench and the software
// header as well, so not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*/cty_pkg.sv"
