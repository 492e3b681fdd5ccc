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

// line_info keeps the request's leading fields and drops its mask and data.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/hyd_pkg.sv" -match "Bits of function variable are not used: 'req'*"

// Every unit receives the whole register configuration and reads its own fields.
lint_off -rule UNUSEDSIGNAL -file "*" -match "*'reg_cfg_i'*"

// The register block answers every APB protection type, so pprot is not decoded.
lint_off -rule UNUSEDSIGNAL -file "*rtl/regs/hyd_regs.sv" -match "Bits of signal are not used: 'apb_req_i'*"

// Address helpers of the bank pipelines take a whole line address and return one
// field of it, and the data index takes the set and way of a stage.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_bank_issue.sv" -match "Bits of function variable are not used: 'line'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_tag_pipe.sv" -match "Bits of function variable are not used: 'line'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_data_pipe.sv" -match "Bits of function variable are not used: 'line'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_data_pipe.sv" -match "Bits of function variable are not used: 'stage'*"

// The parity of a way state covers every field but the parity bit itself.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_slice_pkg.sv" -match "Bits of function variable are not used: 'state'*"

// The way states picked at S1 (hit, victim, walked way) are read for the fields
// their outcome needs. Parity and replacement values come from the whole set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_tag_pipe.sv" -match "Bits of signal are not used: 'hit_state'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_tag_pipe.sv" -match "Bits of signal are not used: 'victim_state'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_tag_pipe.sv" -match "Bits of signal are not used: 'walk_state'*"

// The walker and the MSHR marks are started by their own strobes and read only
// the operation and scope fields of the maintenance command.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_walker.sv" -match "Bits of signal are not used: 'cmd_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_flush_marks.sv" -match "Bits of signal are not used: 'cmd_i'*"

// The install decision reads a few flags of the MSHR view and of the pass marks.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_fill_victim.sv" -match "Bits of signal are not used: 'view_i'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_fill_victim.sv" -match "Bits of signal are not used: 'pass_info_i'*"

// Bank 1 yields write-back buffer entries to bank 0, so only bank 0's want is read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/slice/hyd_slice.sv" -match "Bits of signal are not used: 'wbb_want'*"

// Outputs that an instance does not need (FIFO count and full, arbiter index) are
// left open by name on purpose.
lint_off -rule PINCONNECTEMPTY -file "*"

// The synchronized reset also disables the concurrent assertions of the top, and
// this counts as a synchronous use of the reset flop.
lint_off -rule SYNCASYNCNET -file "*rtl/common/hyd_rst_sync.sv"

// A parked read keeps only the fields that its line request needs again.
lint_off -rule UNUSEDSIGNAL -file "*rtl/port/hyd_port_park.sv" -match "Bits of signal are not used: 'alloc_req_i'*"
