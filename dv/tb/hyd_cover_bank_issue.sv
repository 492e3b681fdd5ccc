// Cover points of a bank's issue stage, from its ports

module hyd_cover_bank_issue
  import hyd_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumReqPorts-1:0] req_valid_i,
    input hyd_line_req_t [Cfg.NumReqPorts-1:0] req_i,
    input logic hold_writes_i,
    input logic wbb_walker_first_i,
    input logic walk_issue_i,
    input logic fill_valid_i,
    input logic fill_issue_i
);

  logic write_arrives;

  always_comb begin
    write_arrives = 1'b0;
    for (int unsigned port = 0; port < Cfg.NumReqPorts; port++) begin
      write_arrives |= req_valid_i[port] && req_i[port].write;
    end
  end

  default clocking @(posedge clk_i);
  endclocking

  // verilog_format: off
  default disable iff (!rst_ni);

  flush_hold_writes: cover property (hold_writes_i && write_arrives);
  flush_walker_claim: cover property (wbb_walker_first_i && walk_issue_i && fill_valid_i && !fill_issue_i);
  // verilog_format: on
endmodule

bind hyd_bank_issue hyd_cover_bank_issue #(
    .Cfg(Cfg)
) u_cover (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .req_valid_i       (req_valid_i),
    .req_i             (req_i),
    .hold_writes_i     (hold_writes_i),
    .wbb_walker_first_i(wbb_walker_first_i),
    .walk_issue_i      (walk_issue_o),
    .fill_valid_i      (fill_valid_i),
    .fill_issue_i      (fill_issue_o)
);
