// Bank map and the default partition of each requester port. A bank map write
// holds the requester ports, waits until the block has been idle for two cycles
// in a row, and commits only if every slice is empty. The register block keeps
// the transfer waiting until drain_done_o and answers PSLVERR on drain_reject_o.
module hyd_regs_ports #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [hyd_pkg::PortIdWidth-1:0] read_index_i,
    input logic read_bankmap_i,
    input logic read_default_part_i,
    output logic [hyd_regs_pkg::RegDataWidth-1:0] read_word_o,
    input logic [hyd_pkg::PortIdWidth-1:0] index_i,
    input logic bankmap_i,
    input logic default_part_i,
    input logic [hyd_regs_pkg::RegDataWidth-1:0] check_value_i,
    output logic rule_err_o,
    input logic commit_i,
    input logic [hyd_regs_pkg::RegDataWidth-1:0] commit_value_i,
    input logic drain_start_i,
    input logic release_i,
    input logic idle_i,
    input logic empty_i,
    output logic drain_done_o,
    output logic drain_reject_o,
    output logic hold_o,
    output hyd_pkg::hyd_bankmap_t bankmap_o,
    output logic [hyd_pkg::MaxReqPorts-1:0][hyd_pkg::PartIdWidth-1:0] default_part_o
);

  import hyd_pkg::*;
  import hyd_regs_pkg::*;

  // Wait after raising hold_o before idle_i is trusted, because the accept
  // signal of the ports is registered at the top.
  localparam int unsigned DrainSettleCycles = 3;
  localparam int unsigned WaitWidth = $clog2(DrainSettleCycles + 1);

  localparam int unsigned BankPosLsb[NumBankBits] = '{
      BankmapPos0Lsb,
      BankmapPos1Lsb,
      BankmapPos2Lsb,
      BankmapPos3Lsb
  };
  localparam int unsigned BankEnLsb[NumBankBits] = '{
      BankmapEn0Lsb,
      BankmapEn1Lsb,
      BankmapEn2Lsb,
      BankmapEn3Lsb
  };

  hyd_bankmap_t bankmap_q;
  logic [MaxReqPorts-1:0][PartIdWidth-1:0] default_part_q;
  logic hold_q;
  logic draining_q;
  logic [WaitWidth-1:0] wait_q;
  logic idle_seen_q;

  // Read
  always_comb begin
    read_word_o = '0;
    if (read_bankmap_i) begin
      for (int unsigned k = 0; k < NumBankBits; k++) begin
        read_word_o[BankPosLsb[k]+:BitPosWidth] = bankmap_q.position[k];
        read_word_o[BankEnLsb[k]] = bankmap_q.enable[k];
      end
    end
    if (read_default_part_i) begin
      read_word_o[DefaultPartPartLsb+:DefaultPartPartWidth] = default_part_q[read_index_i];
    end
  end

  // An enabled bank bit must lie between bit 12 and bit 39
  always_comb begin
    rule_err_o = 1'b0;
    if (bankmap_i) begin
      for (int unsigned k = 0; k < NumBankBits; k++) begin
        if (check_value_i[BankEnLsb[k]] &&
            ((check_value_i[BankPosLsb[k]+:BitPosWidth] < BankmapPos0Min) ||
             (check_value_i[BankPosLsb[k]+:BitPosWidth] > BankmapPos0Max))) begin
          rule_err_o = 1'b1;
        end
      end
    end
  end

  // Drain, then commit once idle_i has been high for two cycles in a row
  assign drain_done_o   = draining_q && (wait_q == '0) && idle_i && idle_seen_q;
  assign drain_reject_o = !empty_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bankmap_q <= '0;
      hold_q <= 1'b0;
      draining_q <= 1'b0;
      wait_q <= '0;
      idle_seen_q <= 1'b0;
    end else begin
      if (drain_start_i) begin
        hold_q <= 1'b1;
        draining_q <= 1'b1;
        wait_q <= WaitWidth'(DrainSettleCycles);
        idle_seen_q <= 1'b0;
      end else if (draining_q) begin
        if (wait_q != '0) begin
          wait_q <= wait_q - 1'b1;
        end else if (!idle_i) begin
          idle_seen_q <= 1'b0;
        end else if (!idle_seen_q) begin
          idle_seen_q <= 1'b1;
        end else begin
          draining_q <= 1'b0;
          if (empty_i) begin
            for (int unsigned k = 0; k < NumBankBits; k++) begin
              bankmap_q.enable[k]   <= commit_value_i[BankEnLsb[k]];
              bankmap_q.position[k] <= commit_value_i[BankPosLsb[k]+:BitPosWidth];
            end
          end
        end
      end

      // The ports see the new map before the hold falls
      if (release_i) begin
        hold_q <= 1'b0;
      end
    end
  end

  // Default partitions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      default_part_q <= '0;
    end else if (commit_i && default_part_i) begin
      default_part_q[index_i] <= commit_value_i[DefaultPartPartLsb+:DefaultPartPartWidth];
    end
  end

  assign bankmap_o = bankmap_q;
  assign default_part_o = default_part_q;
  assign hold_o = hold_q;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_hold_while_draining :
  assert property (draining_q |-> hold_q);
  a_start_when_quiet :
  assert property (drain_start_i |-> !draining_q && !hold_q);
  a_bankmap_only_at_drain_end :
  assert property (!drain_done_o |=> $stable(bankmap_q));
  a_default_part_in_build :
  assert property (commit_i && default_part_i |-> int'(index_i) < Cfg.NumReqPorts);
`endif

endmodule
