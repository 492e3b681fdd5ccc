`verilator_config

// Line and branch points go in the RTL only. Cover properties and covergroups of
// the testbench keep their points.
coverage_off -file "dv/*"

// Every module stays a class of its own, so the slices and banks share one copy of
// their code. Inlined, the array testbench is about 150 MB of C++.
no_inline -module "hyd_*"

// Exclusions
// The coverage build defines SYNTHESIS, so assertion code needs no line here.
// Package functions get no line or branch points, so hyd_pkg.sv needs none either.
// The line above each range names what the range holds, as "// function: NAME",
// "// task: NAME" or "// line: TEXT", and make coverage fails when the source no
// longer holds it there.

// The six walker states are the only values state_q is given, so the two spare
// encodings and this default never occur.
// line: default: state_d = StIdle;
coverage_off -file "rtl/slice/hyd_walker.sv" -lines 202
