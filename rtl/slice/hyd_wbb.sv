// Write-back buffer of a slice
//
// Evicted dirty lines and written-through bytes wait here, in allocation order,
// until the memory port takes them as one whole line per handshake. Lookups
// compare against the entries not yet sent, and a miss on such a line copies it
// from the youngest entry; that entry keeps its place until the copy is done.
// Entries are sequence-numbered in send order, so a miss can also wait for the
// B of one entry by comparing against the count of B responses. The line data
// sits in two RAMs, one for even and one for odd entries, because both banks
// can write consecutive entries in one cycle. Lines are read ahead into a
// two-line queue so that the memory port sees them back to back, and a copy
// read takes the RAM port first.
module hyd_wbb
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_ni,
    input  hyd_reg_cfg_t                                            reg_cfg_i,
    input  logic         [BanksPerSlice-1:0][    LineAddrWidth-1:0] lookup_line_i,
    input  logic         [BanksPerSlice-1:0]                        lookup_valid_i,
    output logic         [BanksPerSlice-1:0][Cfg.NumWbbEntries-1:0] lookup_match_o,
    input  logic         [BanksPerSlice-1:0][Cfg.NumWbbEntries-1:0] s1_match_i,
    output logic         [BanksPerSlice-1:0][      WbbIdxWidth-1:0] youngest_idx_o,
    output logic         [BanksPerSlice-1:0]                        youngest_full_o,
    output logic         [BanksPerSlice-1:0][       WbSeqWidth-1:0] youngest_seq_o,
    input  logic         [BanksPerSlice-1:0]                        copy_set_i,
    input  logic                                                    copy_done_i,
    input  logic         [  WbbIdxWidth-1:0]                        copy_idx_i,
    output logic         [LineDataWidth-1:0]                        copy_data_o,
    output logic         [ WordsPerLine-1:0]                        copy_poison_o,
    input  logic         [BanksPerSlice-1:0]                        reserve_i,
    input  logic         [BanksPerSlice-1:0]                        wants_i,
    input  logic         [BanksPerSlice-1:0]                        walker_issue_i,
    input  logic         [BanksPerSlice-1:0]                        others_hint_i,
    input  logic                                                    power_failed_i,
    output logic         [BanksPerSlice-1:0]                        reserve_ok_o,
    output logic         [BanksPerSlice-1:0]                        walker_ok_o,
    output logic         [BanksPerSlice-1:0]                        spare_ok_o,
    input  logic         [BanksPerSlice-1:0]                        pass_end_i,
    input  logic         [BanksPerSlice-1:0]                        write_i,
    input  hyd_wb_req_t  [BanksPerSlice-1:0]                        line_i,
    output logic                                                    wb_valid_o,
    output hyd_wb_req_t                                             wb_o,
    input  logic                                                    wb_ready_i,
    input  logic                                                    wb_done_valid_i,
    output logic         [   WbSeqWidth-1:0]                        done_count_o,
    output logic                                                    idle_o
);

  localparam int unsigned NumWbb = Cfg.NumWbbEntries;
  localparam int unsigned IdxBits = $clog2(NumWbb);
  localparam int unsigned CountWidth = $clog2(NumWbb + 1);
  localparam int unsigned RsvWidth = $clog2(NumWbb + 1) + 1;
  localparam int unsigned NumHalves = 2;
  localparam int unsigned RowBits = IdxBits - 1;
  localparam int unsigned ReadAhead = 2;
  localparam int unsigned WalkerKeep = BanksPerSlice;
  localparam int unsigned HoldLimit = 8;
  localparam int unsigned HoldWidth = $clog2(HoldLimit + 1);

  // Line data of one entry
  typedef struct packed {
    logic [LineMaskWidth-1:0] mask;
    logic [WordsPerLine-1:0]  poison;
    logic [LineDataWidth-1:0] data;
  } entry_data_t;

  logic [NumWbb-1:0] valid_q;
  logic [NumWbb-1:0] sent_q;
  logic [NumWbb-1:0] copy_q;
  logic [NumWbb-1:0] full_q;
  logic [NumWbb-1:0][WbSeqWidth-1:0] seq_q;
  logic [NumWbb-1:0][LineAddrWidth-1:0] line_q;
  logic [NumWbb-1:0][FoldWidth-1:0] fold_q;
  logic [IdxBits-1:0] alloc_ptr_q;
  logic [IdxBits-1:0] send_ptr_q;
  logic [IdxBits-1:0] fetch_ptr_q;
  logic [IdxBits-1:0] free_ptr_q;
  logic [CountWidth-1:0] used_q;
  logic [RsvWidth-1:0] reserved_q;
  logic [WbSeqWidth-1:0] alloc_seq_q;
  logic [WbSeqWidth-1:0] sent_count_q;
  logic [WbSeqWidth-1:0] done_count_q;

  logic [BanksPerSlice-1:0][IdxBits-1:0] write_idx;
  logic [BanksPerSlice-1:0][WbSeqWidth-1:0] write_seq;
  logic send;
  logic free_head;
  logic [NumWbb-1:0] held;
  logic [RsvWidth-1:0] available;
  logic [1:0] write_count;

  // Lookups see only lines not yet handed to the memory port
  always_comb begin
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      for (int unsigned i = 0; i < NumWbb; i++) begin
        lookup_match_o[bank][i] = lookup_valid_i[bank] && valid_q[i] && !sent_q[i] &&
            (line_q[i] == lookup_line_i[bank]);
      end
    end
  end

  // Youngest match, scanning from the oldest entry
  always_comb begin
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      automatic logic [IdxBits-1:0] young = '0;
      for (int unsigned offset = 0; offset < NumWbb; offset++) begin
        automatic logic [IdxBits-1:0] idx = free_ptr_q + IdxBits'(offset);
        if (s1_match_i[bank][idx]) begin
          young = idx;
        end
      end
      youngest_idx_o[bank]  = WbbIdxWidth'(young);
      youngest_full_o[bank] = full_q[young];
      youngest_seq_o[bank]  = seq_q[young];
    end
  end

  // Entries promised to operations in flight. When both banks want the last
  // free entry they take turns, so a full buffer does not starve one bank's
  // walker and leave the other to finish the flush alone. The turn stays with
  // a bank for up to two cycles, because the MSHR file offers fill passes to
  // the banks in alternate cycles and a turn that moved every cycle could stay
  // out of phase with one bank's offers for good.
  logic one_left;
  logic turn_q;
  logic turn_held_q;
  logic turn_taken;

  assign available = RsvWidth'(NumWbb) - RsvWidth'(used_q) - reserved_q;
  assign one_left = (&wants_i) && (available == RsvWidth'(1));
  assign reserve_ok_o[0] = (available >= RsvWidth'(1)) && !(one_left && turn_q);
  assign reserve_ok_o[1] = (available >= RsvWidth'(1)) && !(one_left && !turn_q);
  assign turn_taken = reserve_i[turn_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_q <= 1'b0;
      turn_held_q <= 1'b0;
    end else if (one_left && (turn_taken || turn_held_q)) begin
      turn_q <= !turn_q;
      turn_held_q <= 1'b0;
    end else if (one_left) begin
      turn_held_q <= 1'b1;
    end else if (turn_taken) begin
      turn_held_q <= 1'b0;
    end
  end

  // Others' turn during a walk
  // After a walker takes an entry, it may take another only while two or more
  // are free, so one freed entry waits for a fill pass or a write. The entry is
  // held back for at most HoldLimit cycles in a row, because a write held for
  // lack of acknowledge space may never take it and the walk must not stall
  // behind it. The power-fail flush never holds an entry back.
  //
  // Nothing is held back until a fill pass or a write has shown in the hints
  // since the walker's take, or a flush with no other traffic would lose an
  // entry for nobody. The sighting is kept, because the MSHR file offers
  // passes to the banks in alternate cycles and the hints can flicker.
  logic others_turn_q;
  logic others_seen_q;
  logic [HoldWidth-1:0] hold_count_q;
  logic walker_took;
  logic other_took;
  logic hold_expired;
  logic holding;
  logic walker_ok;

  assign walker_took = |(reserve_i & walker_issue_i);
  assign other_took = |(reserve_i & ~walker_issue_i);
  assign hold_expired = others_turn_q && (available != '0) &&
      (hold_count_q == HoldWidth'(HoldLimit - 1));

  assign holding = others_turn_q && (others_seen_q || (others_hint_i != '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_turn_q <= 1'b0;
      others_seen_q <= 1'b0;
      hold_count_q  <= '0;
    end else begin
      if (power_failed_i || other_took || walker_took || hold_expired || !others_turn_q) begin
        others_seen_q <= 1'b0;
      end else if (others_hint_i != '0) begin
        others_seen_q <= 1'b1;
      end
      if (power_failed_i || other_took) begin
        others_turn_q <= 1'b0;
      end else if (walker_took) begin
        others_turn_q <= 1'b1;
      end else if (hold_expired) begin
        others_turn_q <= 1'b0;
      end
      if (power_failed_i || other_took || walker_took || hold_expired || !others_turn_q ||
          (available == '0)) begin
        hold_count_q <= '0;
      end else begin
        hold_count_q <= hold_count_q + 1'b1;
      end
    end
  end

  assign walker_ok = power_failed_i || !holding || (available != RsvWidth'(1));
  assign walker_ok_o = {BanksPerSlice{walker_ok}};

  // Room beyond one entry per bank, which is kept for the walker when it has
  // first claim
  assign spare_ok_o[0] = available >= RsvWidth'(WalkerKeep + 1);
  assign spare_ok_o[1] = available >= RsvWidth'(wants_i[0] ? WalkerKeep + 2 : WalkerKeep + 1);

  // New entries in allocation order, bank 0 first
  assign write_idx[0]  = alloc_ptr_q;
  assign write_idx[1]  = alloc_ptr_q + IdxBits'(write_i[0]);
  assign write_seq[0]  = alloc_seq_q;
  assign write_seq[1]  = alloc_seq_q + WbSeqWidth'(write_i[0]);
  assign write_count   = 2'(write_i[0]) + 2'(write_i[1]);

  // Line data RAMs, even entries in half 0 and odd entries in half 1
  logic [NumHalves-1:0] ram_we;
  logic [NumHalves-1:0][RowBits-1:0] ram_waddr;
  entry_data_t [NumHalves-1:0] ram_wdata;
  logic [NumHalves-1:0] ram_re;
  logic [NumHalves-1:0][RowBits-1:0] ram_raddr;
  entry_data_t [NumHalves-1:0] ram_rdata;
  logic fetch;
  logic [IdxBits-1:0] ahead;
  logic copy_half_q;
  logic land_q;
  logic land_half_q;
  entry_data_t landed;
  entry_data_t queue_head;
  entry_data_t send_data;
  logic queue_push;
  logic queue_pop;
  logic queue_empty;
  logic queue_full;

  always_comb begin
    for (int unsigned half = 0; half < NumHalves; half++) begin
      automatic logic from_bank1 = write_i[1] && (write_idx[1][0] == 1'(half));
      ram_we[half] = (write_i[0] && (write_idx[0][0] == 1'(half))) || from_bank1;
      ram_waddr[half] = from_bank1 ? write_idx[1][IdxBits-1:1] : write_idx[0][IdxBits-1:1];
      ram_wdata[half].mask = line_i[0].mask;
      ram_wdata[half].poison = line_i[0].poison;
      ram_wdata[half].data = line_i[0].data;
      if (from_bank1) begin
        ram_wdata[half].mask   = line_i[1].mask;
        ram_wdata[half].poison = line_i[1].poison;
        ram_wdata[half].data   = line_i[1].data;
      end
    end
  end

  // Read ahead of the send pointer while the queue has room; a copy read has
  // the port of its half, because the MSHR file takes the data next cycle
  assign ahead = fetch_ptr_q - send_ptr_q;
  assign fetch = valid_q[fetch_ptr_q] && !sent_q[fetch_ptr_q] &&
      (ahead < IdxBits'(ReadAhead)) && !(copy_done_i && (copy_idx_i[0] == fetch_ptr_q[0]));

  always_comb begin
    for (int unsigned half = 0; half < NumHalves; half++) begin
      automatic logic copy_read = copy_done_i && (copy_idx_i[0] == 1'(half));
      ram_re[half] = copy_read || (fetch && (fetch_ptr_q[0] == 1'(half)));
      ram_raddr[half] = copy_read ? copy_idx_i[IdxBits-1:1] : fetch_ptr_q[IdxBits-1:1];
    end
  end

  for (genvar half = 0; half < NumHalves; half++) begin : gen_ram
    hyd_ram_1r1w #(
        .Depth(NumWbb / NumHalves),
        .Width($bits(entry_data_t)),
        .MaskWidth(1)
    ) u_data_ram (
        .clk_i  (clk_i),
        .re_i   (ram_re[half]),
        .raddr_i(ram_raddr[half]),
        .rdata_o(ram_rdata[half]),
        .we_i   (ram_we[half]),
        .waddr_i(ram_waddr[half]),
        .wmask_i(1'b1),
        .wdata_i(ram_wdata[half])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      land_q <= 1'b0;
      land_half_q <= 1'b0;
      copy_half_q <= 1'b0;
    end else begin
      land_q <= fetch;
      if (fetch) begin
        land_half_q <= fetch_ptr_q[0];
      end
      if (copy_done_i) begin
        copy_half_q <= copy_idx_i[0];
      end
    end
  end

  assign landed = ram_rdata[land_half_q];
  assign copy_data_o = ram_rdata[copy_half_q].data;
  assign copy_poison_o = ram_rdata[copy_half_q].poison;

  // Lines read ahead wait here; an empty queue passes the landing line through
  assign queue_push = land_q && !(queue_empty && send);
  assign queue_pop = send && !queue_empty;

  hyd_fifo #(
      .Depth(ReadAhead),
      .T(entry_data_t)
  ) u_send_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (landed),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_head),
      .empty_o(queue_empty),
      .count_o()
  );

  // Drain in order, no bubble between lines
  assign send_data = queue_empty ? landed : queue_head;
  assign wb_valid_o = !queue_empty || land_q;
  assign wb_o = '{
          line: line_q[send_ptr_q] ^ LineAddrWidth'(fold_q[send_ptr_q]),
          mask: send_data.mask,
          poison: send_data.poison,
          data: send_data.data
      };
  assign send = wb_valid_o && wb_ready_i;

  // A sent entry frees once no copy or S1 lookup still refers to it
  always_comb begin
    held = '0;
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      held = held | s1_match_i[bank];
    end
  end
  assign free_head = valid_q[free_ptr_q] && sent_q[free_ptr_q] && !copy_q[free_ptr_q] &&
      !held[free_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      sent_q <= '0;
      copy_q <= '0;
      seq_q <= '0;
      alloc_ptr_q <= '0;
      send_ptr_q <= '0;
      fetch_ptr_q <= '0;
      free_ptr_q <= '0;
      used_q <= '0;
      reserved_q <= '0;
      alloc_seq_q <= '0;
      sent_count_q <= '0;
      done_count_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
        if (write_i[bank]) begin
          valid_q[write_idx[bank]] <= 1'b1;
          sent_q[write_idx[bank]]  <= 1'b0;
          copy_q[write_idx[bank]]  <= 1'b0;
          seq_q[write_idx[bank]]   <= write_seq[bank];
        end
        if (copy_set_i[bank]) begin
          copy_q[IdxBits'(youngest_idx_o[bank])] <= 1'b1;
        end
      end
      if (copy_done_i) begin
        copy_q[IdxBits'(copy_idx_i)] <= 1'b0;
      end
      if (fetch) begin
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
      if (send) begin
        sent_q[send_ptr_q] <= 1'b1;
        send_ptr_q <= send_ptr_q + 1'b1;
        sent_count_q <= sent_count_q + 1'b1;
      end
      if (free_head) begin
        valid_q[free_ptr_q] <= 1'b0;
        free_ptr_q <= free_ptr_q + 1'b1;
      end
      alloc_ptr_q <= alloc_ptr_q + IdxBits'(write_count);
      alloc_seq_q <= alloc_seq_q + WbSeqWidth'(write_count);
      used_q <= used_q + CountWidth'(write_count) - CountWidth'(free_head);
      reserved_q <= reserved_q + RsvWidth'(reserve_i[0]) + RsvWidth'(reserve_i[1]) -
          RsvWidth'(pass_end_i[0]) - RsvWidth'(pass_end_i[1]);
      if (wb_done_valid_i) begin
        done_count_q <= done_count_q + 1'b1;
      end
    end
  end

  // The bank-map fold of a line is taken as it is written, so the register
  // path does not run on to the memory port. The bank map changes only while
  // the cache is empty, so the fold cannot go stale.
  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      if (write_i[bank]) begin
        line_q[write_idx[bank]] <= line_i[bank].line;
        fold_q[write_idx[bank]] <= bank_fold(
            {line_i[bank].line, LineOffsetWidth'(0)}, reg_cfg_i.bankmap
        );
        full_q[write_idx[bank]] <= &line_i[bank].mask;
      end
    end
  end

  assign done_count_o = done_count_q;
  assign idle_o = (used_q == '0);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o))
  else $error("hyd_wbb: write-back changed before its handshake");
  assert property (wb_valid_o |-> wb_o.line == line_unhash(line_q[send_ptr_q], reg_cfg_i.bankmap))
  else $error("hyd_wbb: bank map changed under a waiting write-back");
  assert property (wb_valid_o |-> valid_q[send_ptr_q] && !sent_q[send_ptr_q])
  else $error("hyd_wbb: line offered for an entry not waiting to be sent");
  assert property (ahead <= IdxBits'(ReadAhead))
  else $error("hyd_wbb: read too far ahead of the send pointer");
  assert property (land_q |-> !queue_full || queue_pop)
  else $error("hyd_wbb: read-ahead line with no room in the queue");
  assert property (write_i[0] |-> !valid_q[write_idx[0]])
  else $error("hyd_wbb: entry overwritten");
  assert property (write_i[1] |-> !valid_q[write_idx[1]])
  else $error("hyd_wbb: entry overwritten");
  assert property (used_q <= CountWidth'(NumWbb))
  else $error("hyd_wbb: more entries than the buffer holds");
  assert property (write_i[0] |-> pass_end_i[0])
  else $error("hyd_wbb: write outside a fill pass");
  assert property (write_i[1] |-> pass_end_i[1])
  else $error("hyd_wbb: write outside a fill pass");
  assert property (pass_end_i != '0 |-> reserved_q >= RsvWidth'(pass_end_i[0]) +
                   RsvWidth'(pass_end_i[1]))
  else $error("hyd_wbb: reservation underflow");
  assert property (wb_done_valid_i |-> sent_count_q != done_count_q)
  else $error("hyd_wbb: write-back done without a write-back outstanding");
  assert property (copy_done_i |-> valid_q[IdxBits'(copy_idx_i)] && copy_q[IdxBits'(copy_idx_i)])
  else $error("hyd_wbb: copy from an entry not holding a copy");
  for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_assert
    assert property (copy_set_i[bank] |-> valid_q[IdxBits'(youngest_idx_o[bank])] &&
                     !copy_q[IdxBits'(youngest_idx_o[bank])])
    else $error("hyd_wbb: second copy from one entry");
    assert property (copy_set_i[bank] |-> youngest_full_o[bank])
    else $error("hyd_wbb: copy from a partly written entry");
  end
  assert property (one_left && !turn_taken && turn_held_q |=> turn_q != $past(turn_q))
  else $error("hyd_wbb: last-entry turn held more than two cycles without a take");
  assert property (one_left && turn_taken |=> turn_q != $past(turn_q))
  else $error("hyd_wbb: last-entry turn kept after its bank took the entry");
  assert property (walker_ok_o != '1 |-> available == RsvWidth'(1))
  else $error("hyd_wbb: more than one entry held back from the walker");
  assert property (hold_count_q < HoldWidth'(HoldLimit))
  else $error("hyd_wbb: entry held back from the walker for more than %0d cycles", HoldLimit);
  assert property (others_turn_q && (available != '0) && !walker_took && !other_took
                   [*HoldLimit] |=> !others_turn_q)
  else $error("hyd_wbb: walker kept waiting with an entry free");
  assert property (power_failed_i |-> walker_ok_o == '1)
  else $error("hyd_wbb: entry held back from the walker after a power failure");
  assert property (power_failed_i |=> !others_turn_q)
  else $error("hyd_wbb: others' turn set after a power failure");
  assert property ((reserve_i & walker_issue_i & ~walker_ok_o) == '0)
  else $error("hyd_wbb: walker took an entry held back for the others");
  assert property ((NumWbb & (NumWbb - 1)) == 0 && NumWbb >= 4)
  else $error("hyd_wbb: NumWbbEntries must be a power of two, at least 4");
`endif

endmodule
