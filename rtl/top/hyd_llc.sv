// Hydroid last-level cache top. Requester ports hash and split bursts into line
// requests, the crossbar carries them to the slices, and each slice answers hits in
// fixed time or keeps misses in its MSHRs until its memory port returns the line.
// The registers configure every unit and collect the slices' counters and errors.
module hyd_llc #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter type req_axi_req_t = hyd_pkg::hyd_req_axi_req_t,
    parameter type req_axi_rsp_t = hyd_pkg::hyd_req_axi_rsp_t,
    parameter type mem_axi_req_t = hyd_pkg::hyd_mem_axi_req_t,
    parameter type mem_axi_rsp_t = hyd_pkg::hyd_mem_axi_rsp_t,
    parameter type apb_req_t = hyd_pkg::hyd_apb_req_t,
    parameter type apb_rsp_t = hyd_pkg::hyd_apb_rsp_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  req_axi_req_t                          req_axi_req_i[Cfg.NumReqPorts],
    output req_axi_rsp_t                          req_axi_rsp_o[Cfg.NumReqPorts],
    output mem_axi_req_t                          mem_axi_req_o[Cfg.NumMemPorts],
    input  mem_axi_rsp_t                          mem_axi_rsp_i[Cfg.NumMemPorts],
    input  apb_req_t                              apb_req_i,
    output apb_rsp_t                              apb_rsp_o,
    input  logic                                  power_fail_i,
    output logic         [hyd_pkg::NumEvents-1:0] event_o,
    output logic                                  flush_done_o,
    output logic                                  irq_o
);
  import hyd_pkg::*;

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumMemPorts = Cfg.NumMemPorts;
  localparam int unsigned SlicesPerMemPort = NumSlices / NumMemPorts;

  // Reset and power-fail synchronization
  logic rst_n;
  logic power_fail;

  hyd_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  hyd_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_power_fail_sync (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .d_i   (power_fail_i),
      .q_o   (power_fail)
  );

  // Registers
  hyd_reg_cfg_t reg_cfg;
  hyd_slice_status_t [NumSlices-1:0] slice_status;
  hyd_err_event_t [NumMemPorts-1:0] mem_err;
  logic idle;

  hyd_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .reg_cfg_o     (reg_cfg),
      .slice_status_i(slice_status),
      .mem_err_i     (mem_err),
      .idle_i        (idle),
      .power_fail_i  (power_fail),
      .flush_done_o  (flush_done_o),
      .irq_o         (irq_o)
  );

  // Ports accept once every slice has invalidated its sets
  logic [NumSlices-1:0] slice_init_done;
  logic accept;

  always_comb begin
    for (int unsigned s = 0; s < NumSlices; s++) begin
      slice_init_done[s] = slice_status[s].init_done;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      accept <= 1'b0;
    end else begin
      accept <= (&slice_init_done) && !reg_cfg.hold_requests;
    end
  end

  // Requester ports
  logic [NumPorts-1:0] port_req_valid;
  hyd_line_req_t [NumPorts-1:0] port_req;
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] port_credit;
  logic [NumPorts-1:0] port_rd_valid;
  hyd_rd_line_t [NumPorts-1:0] port_rd_line;
  logic [NumPorts-1:0][NumSlices-1:0] port_ack_valid;
  hyd_wr_ack_t [NumPorts-1:0][NumSlices-1:0] port_ack;
  logic [NumPorts-1:0] port_idle;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    hyd_port #(
        .Cfg      (Cfg),
        .axi_req_t(req_axi_req_t),
        .axi_rsp_t(req_axi_rsp_t),
        .PortId   (p)
    ) u_port (
        .clk_i           (clk_i),
        .rst_ni          (rst_n),
        .axi_req_i       (req_axi_req_i[p]),
        .axi_rsp_o       (req_axi_rsp_o[p]),
        .reg_cfg_i       (reg_cfg),
        .accept_i        (accept),
        .line_req_valid_o(port_req_valid[p]),
        .line_req_o      (port_req[p]),
        .credit_i        (port_credit[p]),
        .rd_line_valid_i (port_rd_valid[p]),
        .rd_line_i       (port_rd_line[p]),
        .ack_valid_i     (port_ack_valid[p]),
        .ack_i           (port_ack[p]),
        .idle_o          (port_idle[p])
    );
  end

  // Request crossbar and response return
  logic [NumSlices-1:0][NumPorts-1:0] slice_req_valid;
  hyd_line_req_t [NumSlices-1:0][NumPorts-1:0] slice_req;
  logic [NumSlices-1:0][NumPorts-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] slice_credit;
  logic [NumSlices-1:0][NumPorts-1:0] slice_rd_valid;
  hyd_rd_line_t [NumSlices-1:0][NumPorts-1:0] slice_rd_line;
  logic [NumSlices-1:0][NumPorts-1:0] slice_rd_ready;
  logic [NumSlices-1:0][NumPorts-1:0] slice_ack_valid;
  hyd_wr_ack_t [NumSlices-1:0][NumPorts-1:0] slice_ack;
  logic xbar_idle;
  logic rsp_idle;

  hyd_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .port_req_valid_i (port_req_valid),
      .port_req_i       (port_req),
      .port_credit_o    (port_credit),
      .slice_req_valid_o(slice_req_valid),
      .slice_req_o      (slice_req),
      .slice_credit_i   (slice_credit),
      .idle_o           (xbar_idle)
  );

  hyd_rsp_return #(
      .Cfg(Cfg)
  ) u_rsp_return (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .slice_rd_valid_i (slice_rd_valid),
      .slice_rd_line_i  (slice_rd_line),
      .slice_rd_ready_o (slice_rd_ready),
      .slice_ack_valid_i(slice_ack_valid),
      .slice_ack_i      (slice_ack),
      .port_rd_valid_o  (port_rd_valid),
      .port_rd_line_o   (port_rd_line),
      .port_ack_valid_o (port_ack_valid),
      .port_ack_o       (port_ack),
      .idle_o           (rsp_idle)
  );

  // Slices
  logic [NumSlices-1:0] fill_req_valid;
  hyd_fill_req_t [NumSlices-1:0] fill_req;
  logic [NumSlices-1:0] fill_req_ready;
  logic [NumSlices-1:0] fill_beat_valid;
  hyd_fill_beat_t [NumSlices-1:0] fill_beat;
  logic [NumSlices-1:0] wb_valid;
  hyd_wb_req_t [NumSlices-1:0] wb;
  logic [NumSlices-1:0] wb_ready;
  logic [NumSlices-1:0] wb_done_valid;
  hyd_wb_done_t [NumSlices-1:0] wb_done;
  logic [NumSlices-1:0][NumEvents-1:0] slice_event;
  logic [NumSlices-1:0] slice_idle;

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    hyd_slice #(
        .Cfg    (Cfg),
        .SliceId(s)
    ) u_slice (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .reg_cfg_i        (reg_cfg),
        .power_fail_i     (power_fail),
        .req_valid_i      (slice_req_valid[s]),
        .req_i            (slice_req[s]),
        .credit_o         (slice_credit[s]),
        .rd_valid_o       (slice_rd_valid[s]),
        .rd_line_o        (slice_rd_line[s]),
        .rd_ready_i       (slice_rd_ready[s]),
        .ack_valid_o      (slice_ack_valid[s]),
        .ack_o            (slice_ack[s]),
        .fill_req_valid_o (fill_req_valid[s]),
        .fill_req_o       (fill_req[s]),
        .fill_req_ready_i (fill_req_ready[s]),
        .fill_beat_valid_i(fill_beat_valid[s]),
        .fill_beat_i      (fill_beat[s]),
        .wb_valid_o       (wb_valid[s]),
        .wb_o             (wb[s]),
        .wb_ready_i       (wb_ready[s]),
        .wb_done_valid_i  (wb_done_valid[s]),
        .wb_done_i        (wb_done[s]),
        .event_o          (slice_event[s]),
        .status_o         (slice_status[s])
    );

    assign slice_idle[s] = slice_status[s].idle;
  end

  // Memory ports, each serving a group of neighbouring slices
  logic [NumMemPorts-1:0] mem_idle;

  for (genvar m = 0; m < NumMemPorts; m++) begin : g_mem
    localparam int unsigned First = m * SlicesPerMemPort;

    hyd_mem_port #(
        .Cfg       (Cfg),
        .axi_req_t (mem_axi_req_t),
        .axi_rsp_t (mem_axi_rsp_t),
        .NumClients(SlicesPerMemPort),
        .FirstSlice(First)
    ) u_mem_port (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .fill_req_valid_i (fill_req_valid[First+:SlicesPerMemPort]),
        .fill_req_i       (fill_req[First+:SlicesPerMemPort]),
        .fill_req_ready_o (fill_req_ready[First+:SlicesPerMemPort]),
        .fill_beat_valid_o(fill_beat_valid[First+:SlicesPerMemPort]),
        .fill_beat_o      (fill_beat[First+:SlicesPerMemPort]),
        .wb_valid_i       (wb_valid[First+:SlicesPerMemPort]),
        .wb_i             (wb[First+:SlicesPerMemPort]),
        .wb_ready_o       (wb_ready[First+:SlicesPerMemPort]),
        .wb_done_valid_o  (wb_done_valid[First+:SlicesPerMemPort]),
        .wb_done_o        (wb_done[First+:SlicesPerMemPort]),
        .axi_req_o        (mem_axi_req_o[m]),
        .axi_rsp_i        (mem_axi_rsp_i[m]),
        .err_o            (mem_err[m]),
        .idle_o           (mem_idle[m])
    );
  end

  // Events and idle
  always_comb begin
    event_o = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      event_o = event_o | slice_event[s];
    end
  end

  assign idle = (&port_idle) && xbar_idle && rsp_idle && (&slice_idle) && (&mem_idle);

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_n);

  // A port accepts nothing before every slice is initialized
  for (genvar p = 0; p < NumPorts; p++) begin : g_accept_check
    assert property (req_axi_rsp_o[p].ar_ready |-> (&slice_init_done));
    assert property (req_axi_rsp_o[p].aw_ready |-> (&slice_init_done));
  end

  initial begin
    assert (NumSlices % NumMemPorts == 0);
  end
`endif

endmodule
