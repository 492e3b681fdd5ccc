// Per-partition read hit and miss counters summed over slices
module hyd_regs_counters #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  logic [         Cfg.NumSlices-1:0][hyd_pkg::NumPartitions-1:0] read_hit_i,
    input  logic [         Cfg.NumSlices-1:0][hyd_pkg::NumPartitions-1:0] read_miss_i,
    input  logic [hyd_pkg::NumPartitions-1:0]                             hit_clear_i,
    input  logic [hyd_pkg::NumPartitions-1:0]                             miss_clear_i,
    output logic [hyd_pkg::NumPartitions-1:0][ hyd_pkg::CounterWidth-1:0] hit_count_o,
    output logic [hyd_pkg::NumPartitions-1:0][ hyd_pkg::CounterWidth-1:0] miss_count_o
);

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumPartitions = hyd_pkg::NumPartitions;
  localparam int unsigned IncWidth = $clog2(NumSlices + 1);

  // Pulses are registered once because the slices sit far from the registers
  logic [NumSlices-1:0][NumPartitions-1:0] hit_q;
  logic [NumSlices-1:0][NumPartitions-1:0] miss_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q  <= '0;
      miss_q <= '0;
    end else begin
      hit_q  <= read_hit_i;
      miss_q <= read_miss_i;
    end
  end

  // Pulses per partition this cycle
  logic [NumPartitions-1:0][IncWidth-1:0] hit_inc;
  logic [NumPartitions-1:0][IncWidth-1:0] miss_inc;

  always_comb begin
    for (int unsigned p = 0; p < NumPartitions; p++) begin
      hit_inc[p]  = '0;
      miss_inc[p] = '0;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        hit_inc[p]  = hit_inc[p] + IncWidth'(hit_q[s][p]);
        miss_inc[p] = miss_inc[p] + IncWidth'(miss_q[s][p]);
      end
    end
  end

  for (genvar p = 0; p < NumPartitions; p++) begin : g_part
    hyd_regs_counter #(
        .Width   (hyd_pkg::CounterWidth),
        .IncWidth(IncWidth)
    ) u_hit (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(hit_clear_i[p]),
        .inc_i  (hit_inc[p]),
        .count_o(hit_count_o[p])
    );

    hyd_regs_counter #(
        .Width   (hyd_pkg::CounterWidth),
        .IncWidth(IncWidth)
    ) u_miss (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(miss_clear_i[p]),
        .inc_i  (miss_inc[p]),
        .count_o(miss_count_o[p])
    );
  end

endmodule
