// Classes of the top-level testbench
package hyd_tb_pkg;
  timeunit 1ns; timeprecision 1ps;

  import hyd_pkg::*;

  // Build under test
`ifdef HYD_BUILD_EDGE
  localparam hyd_cfg_t Cfg = HydEdgeCfg;
  localparam string BuildName = "edge";
`elsif HYD_BUILD_REDUCED
  localparam hyd_cfg_t Cfg = HydReducedCfg;
  localparam string BuildName = "reduced";
`else
  localparam hyd_cfg_t Cfg = HydArrayCfg;
  localparam string BuildName = "array";
`endif

  localparam int unsigned NumReq = Cfg.NumReqPorts;
  localparam int unsigned NumMem = Cfg.NumMemPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned SlicesPerMem = Cfg.NumSlices / Cfg.NumMemPorts;
  localparam int unsigned BeatBytes = DataWidth / 8;

  // Specification figures
  localparam int unsigned IdleHitLatency = 10;
  localparam int unsigned MaxHitWait = 40;
  localparam int unsigned MaxWindowB = 12;
  localparam int unsigned MaxInitCycles = 1024;

  typedef bit [AddrWidth-1:0] addr_t;
  typedef bit [LineAddrWidth-1:0] line_t;
  typedef bit [DataWidth-1:0] beat_t;
  typedef bit [StrbWidth-1:0] strb_t;
  typedef bit [LineDataWidth-1:0] line_data_t;

  // Testbench-wide state
  longint tb_cycle;
  int unsigned tb_errors;
  int unsigned tb_misses;
  int unsigned tb_max_errors = 20;
  string tb_test_name = "";
  string tb_first_error = "";
  string tb_first_miss = "";

  function automatic void tb_error(string msg);
    tb_errors++;
    if (tb_errors == 1) tb_first_error = msg;
    if (tb_errors <= tb_max_errors) begin
      $display("ERROR cycle %0d: %s", tb_cycle, msg);
    end
  endfunction

  // A measured figure beyond its target: it fails the test like an error, but
  // the result line keeps the two apart, so a known run shows what it failed on.
  function automatic void tb_miss(string msg);
    tb_misses++;
    if (tb_misses == 1) tb_first_miss = msg;
    $display("MISS cycle %0d: %s", tb_cycle, msg);
  endfunction

  function automatic void tb_info(string msg);
    $display("INFO cycle %0d: %s", tb_cycle, msg);
  endfunction

  function automatic void tb_measure(string name, real value, string unit_name);
    if (unit_name == "") begin
      $display("MEASURE %s %0.3f", name, value);
    end else if (value == $floor(value)) begin
      $display("MEASURE %s %0d %s", name, longint'(value), unit_name);
    end else begin
      $display("MEASURE %s %0.2f %s", name, value, unit_name);
    end
  endfunction

  function automatic int unsigned urange(int unsigned lo, int unsigned hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // Bank map in force, for slice and set predictions
  hyd_bankmap_t tb_bankmap = '0;

  function automatic int unsigned slice_of(addr_t addr);
    return line_slice(Cfg, line_hash(addr[AddrWidth-1:LineOffsetWidth], tb_bankmap));
  endfunction

  function automatic int unsigned set_of(addr_t addr);
    return line_set(Cfg, line_hash(addr[AddrWidth-1:LineOffsetWidth], tb_bankmap));
  endfunction

  // Real address of a (slice, set, tag) triple, for building conflict sets
  function automatic addr_t addr_of(int unsigned slice, int unsigned set, longint unsigned tag);
    line_t hashed;
    hashed = line_t'(tag) << ($clog2(Cfg.NumSlices) + $clog2(Cfg.SetsPerSlice));
    hashed |= line_t'(set) << $clog2(Cfg.NumSlices);
    hashed |= line_t'(slice);
    return {line_unhash(hashed, tb_bankmap), 6'b0};
  endfunction

  typedef class hyd_wr_event;

  `include "hyd_axi_txn.svh"
  `include "hyd_mem_model.svh"
  `include "hyd_ref_model.svh"
  `include "hyd_scoreboard.svh"
  `include "hyd_req_bfm.svh"
  `include "hyd_apb_driver.svh"
  `include "hyd_env.svh"
  `include "hyd_test_base.svh"
  `include "hyd_test_basic.svh"
  `include "hyd_test_traffic.svh"
  `include "hyd_test_directed.svh"
  `include "hyd_ref_part.svh"
  `include "hyd_test_part.svh"
  `include "hyd_test_flush.svh"
  `include "hyd_test_stash.svh"
  `include "hyd_test_errors.svh"
  `include "hyd_test_regs.svh"
  `include "hyd_test_model.svh"
  `include "hyd_test_corner.svh"
  `include "hyd_test_hitpath.svh"
  `include "hyd_test_counter.svh"
  `include "hyd_test_mutant.svh"
  `include "hyd_test_queue_model.svh"
  `include "hyd_test_cover.svh"
  `include "hyd_test_registry.svh"

endpackage
