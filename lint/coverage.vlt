`verilator_config

// Line and branch points go in the RTL only. Cover properties and covergroups of
// the testbench keep their points.
coverage_off -file "dv/*"

// Every module stays a class of its own, so the slices and banks share one copy of
// their code. Inlined, the array testbench is about 150 MB of C++.
no_inline -module "hyd_*"

// Exclusions
// The coverage build defines SYNTHESIS, so assertion code needs no line here. The
// ranges below are source lines, and an edit above one must move it.

// tag_lsb and tag_bits size the tag RAM ports and are evaluated at elaboration only.
coverage_off -file "rtl/common/hyd_pkg.sv" -lines 159-164

// addr_unhash has no caller in the RTL. The formal hash properties use it.
coverage_off -file "rtl/common/hyd_pkg.sv" -lines 201-203

// The six walker states are the only values state_q is given, so the two spare
// encodings and this default never occur.
coverage_off -file "rtl/slice/hyd_walker.sv" -lines 202
