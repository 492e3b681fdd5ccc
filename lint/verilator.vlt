`verilator_config

// The package holds constants for every unit, the register map and the testbench,
// so a build top never reads all of them.
lint_off -rule UNUSEDPARAM -file "*rtl/common/hyd_pkg.sv"

// The register package is generated from the register table and carries every
// field's offset and width for software, most of which the RTL never reads.
lint_off -rule UNUSEDPARAM -file "*rtl/regs/hyd_regs_pkg.sv"

// Package helpers take the whole configuration struct and read one or two fields of it.
lint_off -rule UNUSEDSIGNAL -file "*" -match "Bits of function variable are not used: 'cfg'*"

// line_hash forms a full address to reuse addr_hash and keeps only its line bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hyd_pkg.sv" -match "Bits of function variable are not used: 'hashed'*"

// Every unit receives the whole register configuration and reads its own fields.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'reg_cfg_i'*"

// Outputs that an instance does not need (FIFO count and full, arbiter index) are
// left open by name on purpose.
lint_off -rule PINCONNECTEMPTY -file "*"

// The synchronized reset also disables the concurrent assertions of the top, and
// this counts as a synchronous use of the reset flop.
lint_off -rule SYNCASYNCNET -file "*rtl/common/hyd_rst_sync.sv"
