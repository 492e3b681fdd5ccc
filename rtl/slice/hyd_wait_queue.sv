// Read wait queue of one bank
//
// Reads that S1 could not give an MSHR or a merge slot wait here in arrival
// order. The queue is a 1R1W RAM with a prefetched next entry and a head
// register, and holds one entry for every read the ports can have outstanding,
// so it never fills. The head stays until its lookup is settled. A head that
// waits for a particular MSHR which is still full goes back to the tail, so it
// never holds back reads to other lines.
module hyd_wait_queue
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               push_i,
    input  logic                               push_requeue_i,
    input  hyd_wait_entry_t                    push_entry_i,
    input  logic            [Cfg.NumMshrs-1:0] mshr_full_i,
    output logic                               head_valid_o,
    output logic                               head_ready_o,
    output hyd_wait_entry_t                    head_o,
    input  logic                               head_issue_i,
    input  logic                               head_leave_i,
    output logic                               order_load_o,
    output logic            [    AgeWidth-1:0] order_age_o,
    output logic                               next_pending_o,
    output logic                               busy_o
);

  localparam int unsigned Depth = wait_queue_depth(Cfg);
  localparam int unsigned PtrWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned EntryWidth = $bits(hyd_wait_entry_t);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == LastPtr) ? '0 : ptr + 1'b1;
  endfunction

  logic head_valid_q;
  logic head_inflight_q;
  hyd_wait_entry_t head_q;
  logic next_valid_q;
  hyd_wait_entry_t next_q;
  logic read_pending_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] ram_count_q;
  logic [CountWidth:0] entries_q;

  logic [EntryWidth-1:0] ram_rdata;
  hyd_wait_entry_t read_entry;
  logic others_waiting;
  logic rotate;
  logic add;
  hyd_wait_entry_t add_entry;
  logic head_free;
  logic head_take_next;
  logic head_take_read;
  logic head_take_add;
  logic next_keep;
  logic next_take_read;
  logic next_take_add;
  logic ram_write;
  logic ram_read;

  assign read_entry = hyd_wait_entry_t'(ram_rdata);
  assign others_waiting = next_valid_q || read_pending_q || (ram_count_q != '0);

  // Full flags padded to every MSHR index code
  logic [(1<<MshrIdxWidth)-1:0] full_padded;

  assign full_padded = (1 << MshrIdxWidth)'(mshr_full_i);

  // Head back to the tail while its MSHR is still full; a push from S1 has the
  // write port first
  assign rotate = head_valid_q && !head_inflight_q && !head_q.wait_any &&
      full_padded[head_q.wait_idx] && others_waiting && !push_i;

  assign add = push_i || rotate;
  assign add_entry = push_i ? push_entry_i : head_q;

  // Order of the queue: head, next, the RAM read in flight, then the RAM
  assign head_free = !head_valid_q || head_leave_i || rotate;
  assign head_take_next = head_free && next_valid_q;
  assign head_take_read = head_free && !next_valid_q && read_pending_q;
  assign head_take_add = head_free && !next_valid_q && !read_pending_q && (ram_count_q == '0) &&
      add;
  assign next_keep = next_valid_q && !head_take_next;
  assign next_take_read = read_pending_q && !head_take_read;
  assign next_take_add = add && !head_take_add && !next_keep && !read_pending_q &&
      (ram_count_q == '0);
  assign ram_write = add && !head_take_add && !next_take_add;

  // Read ahead only when the data is sure of a place next cycle
  assign ram_read = (ram_count_q != '0) && !read_pending_q && (!next_valid_q || head_take_next);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_inflight_q <= 1'b0;
      next_valid_q <= 1'b0;
      read_pending_q <= 1'b0;
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      ram_count_q <= '0;
      entries_q <= '0;
    end else begin
      head_valid_q <= !head_free || head_take_next || head_take_read || head_take_add;
      if (head_issue_i) begin
        head_inflight_q <= 1'b1;
      end
      if (head_leave_i) begin
        head_inflight_q <= 1'b0;
      end
      next_valid_q   <= next_keep || next_take_read || next_take_add;
      read_pending_q <= ram_read;
      if (ram_write) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (ram_read) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      ram_count_q <= ram_count_q + CountWidth'(ram_write) - CountWidth'(ram_read);
      entries_q <= entries_q + (CountWidth + 1)'(push_i && !push_requeue_i) -
          (CountWidth + 1)'(head_leave_i && !(push_i && push_requeue_i));
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_take_next) begin
      head_q <= next_q;
    end else if (head_take_read) begin
      head_q <= read_entry;
    end else if (head_take_add) begin
      head_q <= add_entry;
    end
    if (next_take_read) begin
      next_q <= read_entry;
    end else if (next_take_add) begin
      next_q <= add_entry;
    end
  end

  hyd_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryWidth),
      .MaskWidth(1)
  ) u_ram (
      .clk_i  (clk_i),
      .re_i   (ram_read),
      .raddr_i(read_ptr_q),
      .rdata_o(ram_rdata),
      .we_i   (ram_write),
      .waddr_i(write_ptr_q),
      .wmask_i(1'b1),
      .wdata_i(add_entry)
  );

  // Stamp of the head's place among the waiters for an MSHR: the head's own,
  // or while the head is in flight, that of the read behind it. The issue
  // stage reorders the place whenever the stamp changes.
  logic head_load;
  logic behind_load;
  logic [AgeWidth-1:0] behind_age;
  logic [AgeWidth-1:0] order_age_q;

  assign head_load = head_take_next || head_take_read || head_take_add;
  assign behind_load = (head_issue_i || (head_valid_q && head_inflight_q && !head_leave_i)) &&
      ((head_issue_i && next_valid_q) || next_take_read || next_take_add);

  always_comb begin
    behind_age = add_entry.age;
    if (next_valid_q) begin
      behind_age = next_q.age;
    end else if (read_pending_q) begin
      behind_age = read_entry.age;
    end
  end

  always_comb begin
    order_age_o = order_age_q;
    if (head_take_next) begin
      order_age_o = next_q.age;
    end else if (head_take_read) begin
      order_age_o = read_entry.age;
    end else if (head_take_add) begin
      order_age_o = add_entry.age;
    end else if (behind_load) begin
      order_age_o = behind_age;
    end
  end

  assign order_load_o = head_load || behind_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_age_q <= '0;
    end else begin
      order_age_q <= order_age_o;
    end
  end

  assign head_valid_o = head_valid_q && !head_inflight_q;
  assign head_o = head_q;
  assign head_ready_o = head_valid_o && (head_q.wait_any || !full_padded[head_q.wait_idx]);
  assign busy_o = head_valid_q || others_waiting;

  // The head is in flight and another read will take its place
  assign next_pending_o = head_valid_q && head_inflight_q && others_waiting;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (ram_write |-> ram_count_q < CountWidth'(Depth))
  else $error("hyd_wait_queue: queue overflow");
  assert property (entries_q <= (CountWidth + 1)'(Depth))
  else $error("hyd_wait_queue: more reads waiting than the ports can have outstanding");
  assert property (entries_q == (CountWidth + 1)'(ram_count_q) + (CountWidth + 1)'(head_valid_q) +
                   (CountWidth + 1)'(next_valid_q) + (CountWidth + 1)'(read_pending_q))
  else $error("hyd_wait_queue: a read was lost or duplicated");
  assert property (head_issue_i |-> head_valid_q && !head_inflight_q)
  else $error("hyd_wait_queue: head issued while in flight or absent");
  assert property (head_leave_i |-> head_valid_q && head_inflight_q)
  else $error("hyd_wait_queue: head left without being issued");
  assert property (push_i && push_requeue_i |-> head_leave_i)
  else $error("hyd_wait_queue: head requeued without leaving");
  assert property (head_issue_i |-> !rotate)
  else $error("hyd_wait_queue: head issued as it rotates");
  assert property (head_valid_q && !head_inflight_q && !head_q.wait_any &&
                   !mshr_full_i[head_q.wait_idx] |-> head_ready_o)
  else $error("hyd_wait_queue: head with a free MSHR not offered");

  assert property (head_valid_q && !head_inflight_q |-> order_age_q == head_q.age)
  else $error("hyd_wait_queue: waiter order of the head carries another stamp");
  assert property (head_valid_q && head_inflight_q && next_valid_q |-> order_age_q == next_q.age)
  else $error("hyd_wait_queue: waiter order of an in-flight head misses the next read's stamp");

  // Every read that enters leaves exactly once; port and reorder tag name it
  localparam int unsigned NumNames = 1 << (PortIdWidth + RobIdxWidth);
  logic [NumNames-1:0] in_queue_q;
  logic [PortIdWidth+RobIdxWidth-1:0] leaving;
  logic [PortIdWidth+RobIdxWidth-1:0] entering;
  logic leave_now;
  logic enter_now;

  assign leaving   = {head_q.port, head_q.tag};
  assign entering  = {push_entry_i.port, push_entry_i.tag};
  assign leave_now = head_leave_i && !(push_i && push_requeue_i);
  assign enter_now = push_i && !push_requeue_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_queue_q <= '0;
    end else begin
      if (leave_now) begin
        in_queue_q[leaving] <= 1'b0;
      end
      if (enter_now) begin
        in_queue_q[entering] <= 1'b1;
      end
    end
  end

  assert property (leave_now |-> in_queue_q[leaving])
  else $error("hyd_wait_queue: read of port %0d tag %0d left twice", head_q.port, head_q.tag);
  assert property (enter_now |-> !in_queue_q[entering])
  else
    $error(
        "hyd_wait_queue: read of port %0d tag %0d entered twice",
        push_entry_i.port,
        push_entry_i.tag
    );
`endif

endmodule
