// MSHR reservations for the oldest waiters of a slice
//
// Each bank reports the oldest waiter for any MSHR that its own reservation
// does not cover, and a free MSHR is reserved for the bank with the older
// report, plus one for the other bank when two are free. A reservation ends in
// the cycle after its lookup issues, and the next one is handed over in that
// cycle. We also tell each queue head whether it may take a spare MSHR without
// a reservation, and close the pool to new misses while MSHRs are scarce.
// A freed MSHR skips the pool for one cycle while anyone waits, so a waiter
// never loses it to a younger miss.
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
    input  logic [BanksPerSlice-1:0]                   waiting_i,
    input  logic [BanksPerSlice-1:0]                   done_i,
    input  logic [ Cfg.NumMshrs-1:0]                   free_i,
    input  logic [BanksPerSlice-1:0]                   pool_intent_i,
    input  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] pool_idx_i,
    output logic [BanksPerSlice-1:0]                   token_valid_o,
    output logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] token_idx_o,
    output logic [ Cfg.NumMshrs-1:0]                   reserved_o,
    output logic [BanksPerSlice-1:0]                   head_take_ok_o,
    output logic                                       pool_closed_o
);

  localparam int unsigned NumMshrs = Cfg.NumMshrs;
  localparam int unsigned IdxBits = $clog2(NumMshrs);
  localparam int unsigned CountWidth = $clog2(NumMshrs + 1);

  // A head that takes an unreserved MSHR is looked up two cycles after the
  // count below is taken. By then up to two reservations per cycle and two
  // allocations from the pool per cycle may have gone, and the other bank may
  // take one more in the same S1 cycle, so eight keep the head sure of one.
  localparam int unsigned SpareMargin = 8;

  logic [BanksPerSlice-1:0] token_valid_q;
  logic [BanksPerSlice-1:0][MshrIdxWidth-1:0] token_idx_q;
  logic [BanksPerSlice-1:0] head_take_ok_q;
  logic pool_closed_q;

  logic [NumMshrs-1:0] candidate;
  logic [IdxBits-1:0] low;
  logic [IdxBits-1:0] high;
  logic [CountWidth-1:0] spare_count;
  logic any;
  logic multi;
  logic spare;
  logic first;
  logic [BanksPerSlice-1:0] want;
  logic [BanksPerSlice-1:0] grant;
  logic [BanksPerSlice-1:0][IdxBits-1:0] grant_idx;
  logic [BanksPerSlice-1:0] claim_first;

  logic [NumMshrs-1:0] free_q;
  logic [NumMshrs-1:0] token_held;
  logic [NumMshrs-1:0] fresh_held;

  always_comb begin
    token_held = '0;
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      if (token_valid_q[bank]) begin
        token_held[IdxBits'(token_idx_q[bank])] = 1'b1;
      end
    end
  end

  // An MSHR stays out of the free pool in the cycle it frees while a bank
  // reports a waiter, so a new miss in S1 can't take it ahead of the waiter
  // that this cycle's grant serves. Both inputs come from flops.
  assign fresh_held = (free_i & ~free_q) & {NumMshrs{|waiter_valid_i}};
  assign reserved_o = token_held | fresh_held;

  // An MSHR that S1 may take from the free pool this cycle is left alone, so
  // a reservation never races an allocation. Both inputs come from flops.
  always_comb begin
    candidate = free_i & ~token_held;
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      if (pool_intent_i[bank]) begin
        candidate[IdxBits'(pool_idx_i[bank])] = 1'b0;
      end
    end
    low  = '0;
    high = '0;
    for (int i = NumMshrs - 1; i >= 0; i--) begin
      if (candidate[i]) begin
        low = IdxBits'(i);
      end
    end
    for (int i = 0; i < NumMshrs; i++) begin
      if (candidate[i]) begin
        high = IdxBits'(i);
      end
    end
    spare_count = '0;
    for (int unsigned i = 0; i < NumMshrs; i++) begin
      spare_count = spare_count + CountWidth'(candidate[i]);
    end
    any   = |candidate;
    multi = low != high;
    spare = spare_count >= CountWidth'(SpareMargin);
  end

  // Bank order by the reports, equal stamps going to bank 0
  always_comb begin
    if (&waiter_valid_i) begin
      first = age_older(waiter_age_i[1], waiter_age_i[0]);
    end else begin
      first = waiter_valid_i[1];
    end
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      claim_first[bank] = waiter_valid_i[bank] && (first == 1'(bank));
    end
  end

  // The bank first in order gets the lowest candidate. The other bank gets the
  // highest only when it differs, so one is left for the first bank's next
  // waiter. A bank that ends its reservation this cycle may take the next.
  always_comb begin
    want = waiter_valid_i & (~token_valid_q | done_i);
    grant = '0;
    grant_idx = '0;
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      if (claim_first[bank]) begin
        grant[bank] = want[bank] && any;
        grant_idx[bank] = low;
      end else begin
        grant[bank] = want[bank] && multi;
        grant_idx[bank] = high;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q  <= '0;
      token_idx_q    <= '0;
      head_take_ok_q <= '0;
      pool_closed_q  <= 1'b0;
      free_q         <= '1;
    end else begin
      free_q <= free_i;
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        if (grant[bank]) begin
          token_valid_q[bank] <= 1'b1;
          token_idx_q[bank]   <= MshrIdxWidth'(grant_idx[bank]);
        end else if (done_i[bank]) begin
          token_valid_q[bank] <= 1'b0;
        end
      end

      // A head may go without a reservation while plenty are free and the
      // other bank has no older waiter left uncovered
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        head_take_ok_q[bank] <= spare && !claim_first[1-bank];
      end
      pool_closed_q <= (|waiting_i) && !spare;
    end
  end

  // Every output leaves from a flop, so nothing of one bank reaches the other
  // bank's issue stage in the same cycle
  assign token_valid_o  = token_valid_q;
  assign token_idx_o    = token_idx_q;
  assign head_take_ok_o = head_take_ok_q;
  assign pool_closed_o  = pool_closed_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_assert
    assert property (done_i[bank] |-> token_valid_q[bank])
    else $error("hyd_mshr_reserve: bank %0d ended a reservation it does not hold", bank);
    // Only the holder's lookup takes a reserved MSHR, one cycle before it ends
    // the reservation
    assert property (token_valid_q[bank] && !free_i[IdxBits'(token_idx_q[bank])] |-> done_i[bank])
    else $error("hyd_mshr_reserve: reserved MSHR %0d taken by another request", token_idx_q[bank]);
    assert property (grant[bank] |-> candidate[grant_idx[bank]])
    else $error("hyd_mshr_reserve: reservation of an MSHR that is not free");
  end

  assert property (&token_valid_q |-> token_idx_q[0] != token_idx_q[1])
  else $error("hyd_mshr_reserve: one MSHR reserved for both banks");
  assert property (&grant |-> grant_idx[0] != grant_idx[1])
  else $error("hyd_mshr_reserve: one MSHR granted to both banks");
  assert property (!(&claim_first))
  else $error("hyd_mshr_reserve: both banks first in order");
`endif

endmodule
