// Walker of a slice: after reset it invalidates every set of both banks
module hyd_walker
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter int unsigned SliceId = 0
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic    [BanksPerSlice-1:0][Cfg.SetsPerSlice/2-1:0] dirty_sets_i,
    output logic    [BanksPerSlice-1:0]                         walk_valid_o,
    output hyd_op_e [BanksPerSlice-1:0]                         walk_op_o,
    output logic    [BanksPerSlice-1:0][     LineAddrWidth-1:0] walk_line_o,
    input  logic    [BanksPerSlice-1:0]                         walk_issue_i,
    output logic                                                init_done_o
);

  localparam int unsigned SliceBits = $clog2(Cfg.NumSlices);
  localparam int unsigned BankSets = Cfg.SetsPerSlice / 2;
  localparam int unsigned BankSetBits = $clog2(BankSets);
  localparam int unsigned BankSetLsb = SliceBits + 1;

  logic [BanksPerSlice-1:0][BankSetBits-1:0] set_q;
  logic [BanksPerSlice-1:0] bank_done_q;
  logic init_done_q;

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank
    assign walk_valid_o[bank] = !bank_done_q[bank];
    assign walk_op_o[bank] = OpInit;
    assign walk_line_o[bank] = (LineAddrWidth'(set_q[bank]) << BankSetLsb) |
        (LineAddrWidth'(bank) << SliceBits) | LineAddrWidth'(SliceId);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        set_q[bank] <= '0;
        bank_done_q[bank] <= 1'b0;
      end else if (walk_issue_i[bank]) begin
        set_q[bank] <= set_q[bank] + 1'b1;
        if (set_q[bank] == BankSetBits'(BankSets - 1)) begin
          bank_done_q[bank] <= 1'b1;
        end
      end
    end
  end

  // Rises once the last set's writes have left S0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else if (&bank_done_q) begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (init_done_o |-> walk_valid_o == '0)
  else $error("hyd_walker: walker active after initialization");
  assert property (walk_issue_i == (walk_issue_i & walk_valid_o))
  else $error("hyd_walker: issue without a walker operation");
`endif

endmodule
