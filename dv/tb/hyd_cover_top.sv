// Cover points of the cache top and its registers

module hyd_cover_top
  import hyd_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input hyd_req_axi_req_t axi_req_i[Cfg.NumReqPorts],
    input hyd_req_axi_rsp_t axi_rsp_i[Cfg.NumReqPorts],
    input logic hold_requests_i,
    input logic [Cfg.NumSlices-1:0][NumEvents-1:0] slice_event_i
);
  localparam int unsigned NumPorts = Cfg.NumReqPorts;

  logic [ NumPorts-1:0] ready;
  logic [ NumPorts-1:0] take;
  logic [ NumPorts-1:0] w_open_q;
  logic [ NumPorts-1:0] ready_seen_q;
  logic [NumEvents-1:0] event_any;
  logic [NumEvents-1:0] event_twice;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port
    assign ready[port] = axi_rsp_i[port].ar_ready || axi_rsp_i[port].aw_ready;
    assign take[port] = (axi_req_i[port].ar_valid && axi_rsp_i[port].ar_ready) ||
        (axi_req_i[port].aw_valid && axi_rsp_i[port].aw_ready);

    // Write burst with beats taken and WLAST still to come
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        w_open_q[port] <= 1'b0;
        ready_seen_q[port] <= 1'b0;
      end else begin
        if (axi_req_i[port].w_valid && axi_rsp_i[port].w_ready) begin
          w_open_q[port] <= !axi_req_i[port].w.last;
        end
        if (ready[port]) ready_seen_q[port] <= 1'b1;
      end
    end
  end

  always_comb begin
    event_any   = '0;
    event_twice = '0;
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      event_twice |= event_any & slice_event_i[slice];
      event_any |= slice_event_i[slice];
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // verilog_format: off
  default disable iff (!rst_ni);

  event_pulse: cover property (event_any != '0);
  event_merged: cover property (event_twice != '0);
  bankmap_mid_burst: cover property (hold_requests_i && (w_open_q != '0));
  first_cycle_access: cover property ((ready & ~ready_seen_q & take) != '0);
  // verilog_format: on
endmodule

module hyd_cover_regs
  import hyd_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input hyd_apb_req_t apb_req_i,
    input hyd_apb_rsp_t apb_rsp_i,
    input hyd_reg_cfg_t reg_cfg_i,
    input hyd_slice_status_t [Cfg.NumSlices-1:0] slice_status_i,
    input logic idle_i,
    input logic power_fail_i,
    input logic maint_busy_i
);
  import hyd_regs_pkg::RegAddrWidth;
  import hyd_regs_pkg::BankmapOffset;
  import hyd_regs_pkg::MaintCmdOffset;
  import hyd_regs_pkg::MaintCmdStartLsb;

  logic write_done;
  logic [RegAddrWidth-1:0] address;
  logic [Cfg.NumSlices-1:0] init_done;
  logic [7:0] error_kinds;

  assign write_done = apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && apb_req_i.pwrite;
  assign address = apb_req_i.paddr[RegAddrWidth-1:0];

  always_comb begin
    error_kinds = '0;
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      init_done[slice] = slice_status_i[slice].init_done;
      if (slice_status_i[slice].err.valid) error_kinds[slice_status_i[slice].err.kind] = 1'b1;
    end
  end

  // What the block was doing in the cycle before reset was asserted. The reset
  // is asynchronous, so the entry is seen at the first clock edge inside it.
  typedef enum logic [2:0] {
    Init,
    Idle,
    Traffic,
    Maintenance,
    BankmapDrain,
    PowerFail
  } activity_e;

  activity_e activity;
  activity_e activity_q;
  logic rst_q;
  logic power_fail_q;

  always_comb begin
    if (power_fail_i) activity = PowerFail;
    else if (!(&init_done)) activity = Init;
    else if (reg_cfg_i.hold_requests) activity = BankmapDrain;
    else if (maint_busy_i) activity = Maintenance;
    else if (!idle_i) activity = Traffic;
    else activity = Idle;
  end

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
    power_fail_q <= power_fail_i && rst_ni;
    if (rst_ni) activity_q <= activity;
  end

  logic reset_entry;

  assign reset_entry = rst_q && !rst_ni;

  // verilog_format: off
  covergroup reset_cg @(posedge clk_i);
    reset_state: coverpoint activity_q iff (reset_entry) {
      bins init = {Init};
      bins idle = {Idle};
      bins traffic = {Traffic};
      bins maintenance = {Maintenance};
      bins bankmap_drain = {BankmapDrain};
      bins power_fail = {PowerFail};
    }
  endgroup
  // verilog_format: on

  // Operation and scope of each accepted START. FLUSH_ALL ignores the scope.
  localparam logic [3:0] CleanAll = {MaintClean, ScopeAll};
  localparam logic [3:0] CleanPart = {MaintClean, ScopePart};
  localparam logic [3:0] CleanRange = {MaintClean, ScopeRange};
  localparam logic [3:0] CleanInvAll = {MaintCleanInv, ScopeAll};
  localparam logic [3:0] CleanInvPart = {MaintCleanInv, ScopePart};
  localparam logic [3:0] CleanInvRange = {MaintCleanInv, ScopeRange};
  localparam logic [3:0] FlushFirst = {MaintFlushAll, 2'b00};
  localparam logic [3:0] FlushLast = {MaintFlushAll, 2'b11};

  logic [3:0] maint_code;

  assign maint_code = {reg_cfg_i.maint.op, reg_cfg_i.maint.scope};

  // verilog_format: off
  covergroup maint_cg @(posedge clk_i);
    maint_op_scope: coverpoint maint_code iff (rst_ni && reg_cfg_i.maint.start) {
      bins clean_all = {CleanAll};
      bins clean_part = {CleanPart};
      bins clean_range = {CleanRange};
      bins clean_inv_all = {CleanInvAll};
      bins clean_inv_part = {CleanInvPart};
      bins clean_inv_range = {CleanInvRange};
      bins flush_all = {[FlushFirst : FlushLast]};
    }
  endgroup
  // verilog_format: on

  reset_cg reset_cov = new();
  maint_cg maint_cov = new();

  default clocking @(posedge clk_i);
  endclocking

  // verilog_format: off
  default disable iff (!rst_ni);

  // Bank map and maintenance commands
  bankmap_accept: cover property (write_done && address == BankmapOffset && !apb_rsp_i.pslverr);
  bankmap_reject: cover property (write_done && address == BankmapOffset && apb_rsp_i.pslverr);
  maint_busy_reject: cover property (write_done && address == MaintCmdOffset && apb_rsp_i.pslverr &&
                                     apb_req_i.pwdata[MaintCmdStartLsb] && maint_busy_i);
  power_fail_during_op: cover property (power_fail_i && !power_fail_q && maint_busy_i);

  // Errors
  ecc_single: cover property (error_kinds[ErrDataSingle]);
  ecc_double: cover property (error_kinds[ErrDataDouble]);
  tag_parity: cover property (error_kinds[ErrTagParity]);

  // Resets, sampled outside the default disable
  reset_mid_traffic: cover property (disable iff (1'b0) reset_entry && activity_q == Traffic);
  // verilog_format: on
endmodule

bind hyd_llc hyd_cover_top #(
    .Cfg(Cfg)
) u_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .axi_req_i      (req_axi_req_i),
    .axi_rsp_i      (req_axi_rsp_o),
    .hold_requests_i(reg_cfg.hold_requests),
    .slice_event_i  (slice_event)
);

bind hyd_regs hyd_cover_regs #(
    .Cfg(Cfg)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .apb_req_i     (apb_req_i),
    .apb_rsp_i     (apb_rsp_o),
    .reg_cfg_i     (reg_cfg_o),
    .slice_status_i(slice_status_i),
    .idle_i        (idle_i),
    .power_fail_i  (power_fail_i),
    .maint_busy_i  (maint_busy)
);
