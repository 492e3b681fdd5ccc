# Reorder buffer, R turn, MSHR, wait queue and arbiter proofs, read after the formal lists of the Makefile

FORMAL_ADDED := rob turn mshr wait-queue rr-arb
FORMAL_PROOFS += $(FORMAL_ADDED)
FORMAL_BENCHES += $(FORMAL_ADDED)

FORMAL_SRC_rob := rtl/common/hyd_pkg.sv rtl/common/hyd_macro_pkg.sv \
  $(wildcard rtl/common/macros/fakeregfile_*.sv) rtl/common/hyd_ram_1r1w.sv rtl/common/hyd_fifo.sv \
  rtl/port/hyd_port_turn.sv rtl/port/hyd_port_rob.sv
FORMAL_SRC_mshr := rtl/common/hyd_pkg.sv rtl/common/hyd_macro_pkg.sv rtl/common/hyd_ram_1r1w.sv \
  rtl/common/hyd_fifo.sv rtl/common/hyd_rr_arb.sv rtl/slice/hyd_slice_pkg.sv \
  rtl/slice/hyd_mshr_line_buf.sv rtl/slice/hyd_mshr_file.sv rtl/slice/hyd_wbb.sv

FORMAL_SRC_wait-queue := rtl/common/hyd_pkg.sv rtl/common/hyd_macro_pkg.sv \
  $(wildcard rtl/common/macros/fakeregfile_*.sv) rtl/common/hyd_ram_1r1w.sv rtl/slice/hyd_slice_pkg.sv \
  rtl/slice/hyd_wait_queue.sv

FORMAL_SRC_turn := rtl/port/hyd_port_turn.sv
FORMAL_TASKS_turn := four eight

FORMAL_SRC_rr-arb := rtl/common/hyd_rr_arb.sv
FORMAL_TASKS_rr-arb := four five turn

# The formal target may already have been read, so the added checks are named here too
formal: $(foreach p,$(FORMAL_ADDED),formal-$(p)-proof formal-$(p)-sim)
