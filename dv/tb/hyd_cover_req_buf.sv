// Cover points of a bank's request buffers, from their entry flags

module hyd_cover_req_buf
  import hyd_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [2*Cfg.NumReqPorts*Cfg.ReqBufDepth-1:0] valid_i
);
  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned Depth = Cfg.ReqBufDepth;
  localparam int unsigned PerKind = NumPorts * Depth;

  // Entries are numbered kind, then port, then entry
  logic read_full;
  logic write_full;

  always_comb begin
    read_full  = 1'b0;
    write_full = 1'b0;
    for (int unsigned port = 0; port < NumPorts; port++) begin
      read_full |= &valid_i[port*Depth+:Depth];
      write_full |= &valid_i[PerKind+port*Depth+:Depth];
    end
  end

  typedef enum logic [1:0] {
    NotFull,
    ReadFull,
    WriteFull,
    BothFull
  } full_e;

  full_e full;

  assign full = full_e'({write_full, read_full});

  covergroup full_cg @(posedge clk_i);
    req_entries_full: coverpoint full iff (rst_ni) {
      bins read = {ReadFull, BothFull};
      bins write = {WriteFull, BothFull};
    }
  endgroup

  full_cg full_cov = new();
endmodule

bind hyd_req_buf hyd_cover_req_buf #(
    .Cfg(Cfg)
) u_cover (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .valid_i(valid_o)
);
