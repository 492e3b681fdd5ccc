// MSHR reservations for the oldest waiter of a slice
//
// A bank whose queue head or a write entry waits for any MSHR reports its
// oldest such waiter through a register. A free MSHR is reserved for the bank
// with the older waiter, and the bank issues that waiter once with the
// reserved index. The reservation ends when that lookup is settled in S1 or
// when the bank hands it back.
module hyd_mshr_reserve
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic [BanksPerSlice-1:0]                   waiter_valid_i,
    input  logic [BanksPerSlice-1:0][    AgeWidth-1:0] waiter_age_i,
    input  logic [BanksPerSlice-1:0]                   done_i,
    input  logic [ Cfg.NumMshrs-1:0]                   free_i,
    input  logic [BanksPerSlice-1:0]                   pool_intent_i,
    input  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] pool_idx_i,
    output logic [BanksPerSlice-1:0]                   token_valid_o,
    output logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] token_idx_o,
    output logic [ Cfg.NumMshrs-1:0]                   reserved_o
);

  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned IdxBits = $clog2(NumMshrs);

  logic [BanksPerSlice-1:0] token_valid_q;
  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] token_idx_q;
  logic [NumMshrs-1:0] candidate;
  logic [IdxBits-1:0] low;
  logic any;
  logic older_bank;
  logic [BanksPerSlice-1:0] want;
  logic [BanksPerSlice-1:0] grant;

  always_comb begin
    reserved_o = '0;
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      if (token_valid_q[bank]) begin
        reserved_o[IdxBits'(token_idx_q[bank])] = 1'b1;
      end
    end
  end

  // An MSHR that S1 may take from the free pool this cycle is left alone, so
  // a reservation never races an allocation. Both inputs come from flops.
  always_comb begin
    candidate = free_i & ~reserved_o;
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      if (pool_intent_i[bank]) begin
        candidate[IdxBits'(pool_idx_i[bank])] = 1'b0;
      end
    end
    low = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      if (candidate[i]) begin
        low = IdxBits'(i);
      end
    end
    any = |candidate;
  end

  // Only the bank whose waiter is the older of the two may take a free MSHR,
  // equal stamps going to bank 0. A bank that holds a reservation reports its
  // next waiter, so the other bank's younger waiter can't slip in between.
  always_comb begin
    older_bank = age_older(waiter_age_i[1], waiter_age_i[0]);
    want = waiter_valid_i & ~token_valid_q;
    grant = '0;
    if (any) begin
      if (&waiter_valid_i) begin
        grant[older_bank] = want[older_bank];
      end else begin
        grant = want;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= '0;
      token_idx_q   <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        if (done_i[bank]) begin
          token_valid_q[bank] <= 1'b0;
        end else if (grant[bank]) begin
          token_valid_q[bank] <= 1'b1;
          token_idx_q[bank]   <= MshrIdxWidth'(low);
        end
      end
    end
  end

  assign token_valid_o = token_valid_q;
  assign token_idx_o   = token_idx_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_assert
    assert property (done_i[bank] |-> token_valid_q[bank])
    else $error("hyd_mshr_reserve: bank %0d ended a reservation it does not hold", bank);
    // Only the holder's lookup takes a reserved MSHR, and it ends the reservation
    // in the next cycle
    assert property (token_valid_q[bank] && !free_i[IdxBits'(token_idx_q[bank])] |-> done_i[bank])
    else $error("hyd_mshr_reserve: reserved MSHR %0d taken by another request", token_idx_q[bank]);
    assert property (grant[bank] |-> candidate[low])
    else $error("hyd_mshr_reserve: reservation of an MSHR that is not free");
  end

  assert property (&token_valid_q |-> token_idx_q[0] != token_idx_q[1])
  else $error("hyd_mshr_reserve: one MSHR reserved for both banks");
  assert property ($onehot0(grant))
  else $error("hyd_mshr_reserve: two reservations in one cycle");
`endif

endmodule
