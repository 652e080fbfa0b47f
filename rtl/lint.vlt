`verilator_config

// Widths, offsets and sizes in cty_pkg serve the testbench and the software
// header as well, so not every one is read by the RTL
lint_off -rule UNUSEDPARAM -file "*/cty_pkg.sv"

// The tx_stamp_t field abort is a C library name; Verilator mangles it in
// the generated model, so the warning has no effect on the build
lint_off -rule SYMRSVDWORD -file "*/cty_pkg.sv"

// The bound checkers sample the synchronized reset on the clock to hold
// their properties off; the design itself uses it only as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*/cty_sync_rst.sv"

// Widths and layout constants in cty_tsch_pkg serve the testbench and the
// software header as well
lint_off -rule UNUSEDPARAM -file "*/cty_tsch_pkg.sv"

// The field names template and queue are C++ words; Verilator mangles them in
// the generated model, so the warning has no effect on the build
lint_off -rule SYMRSVDWORD -file "*/cty_tsch_pkg.sv"
