// Write-back buffer of a slice
//
// Evicted dirty lines and written-through bytes wait here, in allocation order,
// until the memory port takes them as one whole line per handshake. Lookups
// compare against the entries not yet sent, and a miss on such a line copies it
// from the youngest entry; that entry keeps its place until the copy is done.
// Entries are sequence-numbered in send order, so a miss can also wait for the
// B of one entry by comparing against the count of B responses.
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
    input  logic                                                    bank0_wants_i,
    output logic         [BanksPerSlice-1:0]                        reserve_ok_o,
    input  logic         [BanksPerSlice-1:0]                        pass_end_i,
    input  logic         [BanksPerSlice-1:0]                        write_i,
    input  hyd_wb_line_t [BanksPerSlice-1:0]                        line_i,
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

  logic [NumWbb-1:0] valid_q;
  logic [NumWbb-1:0] sent_q;
  logic [NumWbb-1:0] copy_q;
  logic [NumWbb-1:0][WbSeqWidth-1:0] seq_q;
  hyd_wb_line_t [NumWbb-1:0] line_q;
  logic [IdxBits-1:0] alloc_ptr_q;
  logic [IdxBits-1:0] send_ptr_q;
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
            (line_q[i].line == lookup_line_i[bank]);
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
      youngest_full_o[bank] = &line_q[young].mask;
      youngest_seq_o[bank]  = seq_q[young];
    end
  end

  assign copy_data_o = line_q[IdxBits'(copy_idx_i)].data;
  assign copy_poison_o = line_q[IdxBits'(copy_idx_i)].poison;

  // Entries promised to fill passes in flight
  assign available = RsvWidth'(NumWbb) - RsvWidth'(used_q) - reserved_q;
  assign reserve_ok_o[0] = available >= RsvWidth'(1);
  assign reserve_ok_o[1] = available >= RsvWidth'(bank0_wants_i ? 2 : 1);

  // New entries in allocation order, bank 0 first
  assign write_idx[0] = alloc_ptr_q;
  assign write_idx[1] = alloc_ptr_q + IdxBits'(write_i[0]);
  assign write_seq[0] = alloc_seq_q;
  assign write_seq[1] = alloc_seq_q + WbSeqWidth'(write_i[0]);
  assign write_count = 2'(write_i[0]) + 2'(write_i[1]);

  // Drain in order, no bubble between lines
  assign wb_valid_o = valid_q[send_ptr_q] && !sent_q[send_ptr_q];
  assign wb_o = '{
          line: line_unhash(line_q[send_ptr_q].line, reg_cfg_i.bankmap),
          mask: line_q[send_ptr_q].mask,
          poison: line_q[send_ptr_q].poison,
          data: line_q[send_ptr_q].data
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

  always_ff @(posedge clk_i) begin
    for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
      if (write_i[bank]) begin
        line_q[write_idx[bank]] <= line_i[bank];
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
  assert property ((NumWbb & (NumWbb - 1)) == 0)
  else $error("hyd_wbb: NumWbbEntries must be a power of two");
`endif

endmodule
