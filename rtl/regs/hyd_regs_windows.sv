// Stash window registers with their alignment and size rules
module hyd_regs_windows (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                     [    hyd_pkg::WindowIdWidth-1:0] read_index_i,
    input  logic                                                      read_base_lo_i,
    input  logic                                                      read_base_hi_i,
    input  logic                                                      read_ctrl_i,
    output logic                     [hyd_regs_pkg::RegDataWidth-1:0] read_word_o,
    input  logic                     [    hyd_pkg::WindowIdWidth-1:0] index_i,
    input  logic                                                      base_lo_i,
    input  logic                                                      base_hi_i,
    input  logic                                                      ctrl_i,
    input  logic                     [hyd_regs_pkg::RegDataWidth-1:0] check_value_i,
    output logic                                                      rule_err_o,
    input  logic                                                      commit_i,
    input  logic                     [hyd_regs_pkg::RegDataWidth-1:0] commit_value_i,
    output hyd_pkg::hyd_window_cfg_t [       hyd_pkg::NumWindows-1:0] window_o
);

  import hyd_pkg::*;
  import hyd_regs_pkg::*;

  localparam int unsigned AddrLoWidth = CqwinBaseLoAddrWidth;
  localparam int unsigned AddrHiWidth = CqwinBaseHiAddrWidth;

  function automatic logic base_aligned(logic [LineAddrWidth-1:0] base,
                                        logic [WindowSizeWidth-1:0] size_log2);
    logic [LineAddrWidth-1:0] low_mask;
    low_mask = (LineAddrWidth'(1) << (size_log2 - WindowSizeWidth'(LineOffsetWidth))) - 1'b1;
    return (base & low_mask) == '0;
  endfunction

  hyd_window_cfg_t [NumWindows-1:0] window_q;

  // Read
  hyd_window_cfg_t read_window;

  assign read_window = window_q[read_index_i];

  always_comb begin
    read_word_o = '0;
    if (read_base_lo_i) begin
      read_word_o[CqwinBaseLoAddrLsb+:AddrLoWidth] = read_window.base[AddrLoWidth-1:0];
    end
    if (read_base_hi_i) begin
      read_word_o[CqwinBaseHiAddrLsb+:AddrHiWidth] = read_window.base[LineAddrWidth-1:AddrLoWidth];
    end
    if (read_ctrl_i) begin
      read_word_o[CqwinCtrlEnLsb] = read_window.enable;
      read_word_o[CqwinCtrlSizeLog2Lsb+:CqwinCtrlSizeLog2Width] = read_window.size_log2;
      read_word_o[CqwinCtrlPartLsb+:CqwinCtrlPartWidth] = read_window.part;
      read_word_o[CqwinCtrlEventLsb+:CqwinCtrlEventWidth] = read_window.event_id;
    end
  end

  // Rules: an enabled window always has a legal size and a base aligned to it
  logic window_enable;
  logic [WindowSizeWidth-1:0] window_size;
  logic [LineAddrWidth-1:0] window_base;
  logic [WindowSizeWidth-1:0] new_size;
  logic [LineAddrWidth-1:0] new_base;

  assign window_enable = window_q[index_i].enable;
  assign window_size = window_q[index_i].size_log2;
  assign window_base = window_q[index_i].base;
  assign new_size = check_value_i[CqwinCtrlSizeLog2Lsb+:CqwinCtrlSizeLog2Width];

  always_comb begin
    new_base = window_base;
    if (base_lo_i) begin
      new_base[AddrLoWidth-1:0] = check_value_i[CqwinBaseLoAddrLsb+:AddrLoWidth];
    end
    if (base_hi_i) begin
      new_base[LineAddrWidth-1:AddrLoWidth] = check_value_i[CqwinBaseHiAddrLsb+:AddrHiWidth];
    end
  end

  always_comb begin
    rule_err_o = 1'b0;
    if (ctrl_i) begin
      if ((new_size < CqwinCtrlSizeLog2Min) || (new_size > CqwinCtrlSizeLog2Max)) begin
        rule_err_o = 1'b1;
      end else if (check_value_i[CqwinCtrlEnLsb] && !base_aligned(window_base, new_size)) begin
        rule_err_o = 1'b1;
      end
    end
    if (base_lo_i || base_hi_i) begin
      rule_err_o = window_enable && !base_aligned(new_base, window_size);
    end
  end

  // Write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned w = 0; w < NumWindows; w++) begin
        window_q[w].enable <= CqwinCtrlEnReset;
        window_q[w].base <= '0;
        window_q[w].size_log2 <= CqwinCtrlSizeLog2Reset;
        window_q[w].part <= CqwinCtrlPartReset;
        window_q[w].event_id <= CqwinCtrlEventReset;
      end
    end else if (commit_i) begin
      if (base_lo_i) begin
        window_q[index_i].base[AddrLoWidth-1:0] <= commit_value_i[CqwinBaseLoAddrLsb+:AddrLoWidth];
      end
      if (base_hi_i) begin
        window_q[index_i].base[LineAddrWidth-1:AddrLoWidth] <=
            commit_value_i[CqwinBaseHiAddrLsb+:AddrHiWidth];
      end
      if (ctrl_i) begin
        window_q[index_i].enable <= commit_value_i[CqwinCtrlEnLsb];
        window_q[index_i].size_log2 <= commit_value_i[CqwinCtrlSizeLog2Lsb+:CqwinCtrlSizeLog2Width];
        window_q[index_i].part <= commit_value_i[CqwinCtrlPartLsb+:CqwinCtrlPartWidth];
        window_q[index_i].event_id <= commit_value_i[CqwinCtrlEventLsb+:CqwinCtrlEventWidth];
      end
    end
  end

  assign window_o = window_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar w = 0; w < NumWindows; w++) begin : g_check
    a_enabled_legal :
    assert property (window_q[w].enable |->
        (window_q[w].size_log2 >= CqwinCtrlSizeLog2Min) &&
        (window_q[w].size_log2 <= CqwinCtrlSizeLog2Max) &&
        base_aligned(
        window_q[w].base, window_q[w].size_log2
    ));
  end
`endif

endmodule
