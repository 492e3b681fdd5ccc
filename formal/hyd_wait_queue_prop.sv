// Read wait queue: exactly-once, order and head readiness properties
module hyd_wait_queue_prop #(
    parameter int unsigned Ports = 2,
    parameter int unsigned RobEntries = 2,
    parameter int unsigned IssueBound = 3,
    parameter int unsigned HeadLoad = 1
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       push_i,
    input  logic [           hyd_pkg::PortIdWidth-1:0] push_port_i,
    input  logic [           hyd_pkg::RobIdxWidth-1:0] push_tag_i,
    input  logic                                       push_wait_any_i,
    input  logic [          hyd_pkg::MshrIdxWidth-1:0] push_wait_idx_i,
    input  logic                                       turn_away_i,
    input  logic [hyd_pkg::HydReducedCfg.NumMshrs-1:0] mshr_full_i,
    input  logic                                       reserved_i,
    input  logic                                       issue_i,
    output logic                                       head_ready_o,
    output logic                                       settle_o,
    output logic                                       fresh_o
);
  import hyd_pkg::*;
  import hyd_slice_pkg::*;

  // Same RTL, with the ports and reorder entries cut so the queue is short
  function automatic hyd_cfg_t small_cfg();
    hyd_cfg_t cfg;
    cfg = HydReducedCfg;
    cfg.NumReqPorts = Ports;
    cfg.RobEntries = RobEntries;
    return cfg;
  endfunction

  localparam hyd_cfg_t Cfg = small_cfg();
  localparam int unsigned Depth = Ports * RobEntries;
  localparam int unsigned NameWidth = $clog2(Ports) + $clog2(RobEntries);
  localparam int unsigned NumNames = Ports * RobEntries;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned WaitWidth = $clog2(IssueBound + HeadLoad + 2);
  localparam int unsigned NumMshrs = Cfg.NumMshrs;

  typedef logic [NameWidth-1:0] name_t;

  // A read is named by its port and reorder tag
  function automatic name_t name_of(logic [PortIdWidth-1:0] port, logic [RobIdxWidth-1:0] tag);
    return name_t'({port[$clog2(Ports)-1:0], tag[$clog2(RobEntries)-1:0]});
  endfunction

  // Unit under proof
  hyd_wait_entry_t push_entry;
  hyd_wait_entry_t head;
  logic head_valid;
  logic issued_q;
  logic head_leave;
  logic push;
  logic requeue;
  logic busy;
  logic next_pending;

  always_comb begin
    push_entry = '0;
    push_entry.port = push_port_i;
    push_entry.tag = push_tag_i;
    push_entry.wait_any = push_wait_any_i;
    push_entry.wait_idx = push_wait_idx_i;
    if (requeue) begin
      push_entry.port = head.port;
      push_entry.tag  = head.tag;
    end
  end

  // S1 settles an issued head one cycle later; a turned-away head requeues
  assign head_leave = issued_q;
  assign requeue = issued_q && turn_away_i;
  assign push = push_i || requeue;

  hyd_wait_queue #(
      .Cfg(Cfg)
  ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_i         (push),
      .push_requeue_i (requeue),
      .push_entry_i   (push_entry),
      .mshr_full_i    (mshr_full_i),
      .head_valid_o   (head_valid),
      .head_ready_o   (head_ready_o),
      .head_o         (head),
      .head_issue_i   (issue_i),
      .head_leave_i   (head_leave),
      .order_load_o   (),
      .order_age_o    (),
      .next_pending_o (next_pending),
      .busy_o         (busy)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
    end else begin
      issued_q <= issue_i;
    end
  end

  assign settle_o = issued_q;

  // Reference queue: slot 0 is the head. A head that waits for a full MSHR
  // may go to the tail when others wait and S1 is not pushing.
  name_t [Depth-1:0] names_q;
  logic [Depth-1:0] any_q;
  logic [Depth-1:0][MshrIdxWidth-1:0] idx_q;
  logic [CountWidth-1:0] count_q;
  logic [NumNames-1:0] inside_q;
  logic inflight_q;
  logic rotate;
  logic remove;
  name_t head_name;

  assign head_name = name_of(head.port, head.tag);
  // The queue picks the cycle of a rotation; the reference follows it and
  // checks that the rules allowed it
  assign rotate = u_queue.rotate;
  assign remove = head_leave || rotate;
  assign fresh_o = !push_i || !inside_q[name_of(push_port_i, push_tag_i)];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      names_q <= '0;
      any_q <= '0;
      idx_q <= '0;
      count_q <= '0;
      inside_q <= '0;
      inflight_q <= 1'b0;
    end else begin
      automatic name_t [Depth-1:0] names = names_q;
      automatic logic [Depth-1:0] any = any_q;
      automatic logic [Depth-1:0][MshrIdxWidth-1:0] idx = idx_q;
      automatic int unsigned count = int'(count_q);
      automatic name_t first = names_q[0];
      automatic logic first_any = any_q[0];
      automatic logic [MshrIdxWidth-1:0] first_idx = idx_q[0];

      if (remove) begin
        for (int unsigned slot = 0; slot + 1 < Depth; slot++) begin
          names[slot] = names[slot+1];
          any[slot]   = any[slot+1];
          idx[slot]   = idx[slot+1];
        end
        count--;
      end
      if (rotate) begin
        names[count] = first;
        any[count]   = first_any;
        idx[count]   = first_idx;
        count++;
      end
      if (push) begin
        names[count] = name_of(push_entry.port, push_entry.tag);
        any[count]   = push_entry.wait_any;
        idx[count]   = push_entry.wait_idx;
        count++;
      end
      names_q <= names;
      any_q   <= any;
      idx_q   <= idx;
      count_q <= CountWidth'(count);

      if (head_leave && !requeue) begin
        inside_q[first] <= 1'b0;
      end
      if (push_i) begin
        inside_q[name_of(push_port_i, push_tag_i)] <= 1'b1;
      end
      if (issue_i) begin
        inflight_q <= 1'b1;
      end else if (head_leave) begin
        inflight_q <= 1'b0;
      end
    end
  end

  // The issue stage takes an eligible head within IssueBound cycles. A head
  // that waits for any MSHR and holds the reservation must then leave within
  // that bound plus the cycles the queue needs to bring it to the head.
  logic [WaitWidth-1:0] ready_wait_q;
  logic [WaitWidth:0] reserved_wait_q;
  logic eligible;
  logic reserved_head;

  assign eligible = head_ready_o && (!head.wait_any || reserved_i);
  assign reserved_head = count_q != '0 && any_q[0] && reserved_i && !inflight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_wait_q <= '0;
      reserved_wait_q <= '0;
    end else begin
      if (issue_i || !eligible) begin
        ready_wait_q <= '0;
      end else if (ready_wait_q != '1) begin
        ready_wait_q <= ready_wait_q + 1'b1;
      end
      if (issue_i || !reserved_head) begin
        reserved_wait_q <= '0;
      end else if (reserved_wait_q != '1) begin
        reserved_wait_q <= reserved_wait_q + 1'b1;
      end
    end
  end

  // Checked conditions
  logic order_ok;
  logic rotate_ok;
  logic once_ok;
  logic ready_ok;
  logic bound_ok;
  logic idle_ok;
  logic pending_ok;

  assign order_ok = !head_valid || (count_q != '0 && head_name == names_q[0] &&
      head.wait_any == any_q[0] && (head.wait_any || head.wait_idx == idx_q[0]));
  assign rotate_ok = !rotate || (count_q > CountWidth'(1) && !inflight_q && !any_q[0] &&
      mshr_full_i[idx_q[0]] && !push);
  assign once_ok = !(head_leave && !requeue) || inside_q[names_q[0]];
  assign ready_ok = !(head_valid && (head.wait_any || !mshr_full_i[head.wait_idx])) || head_ready_o;
  assign bound_ok = reserved_wait_q <= (WaitWidth + 1)'(IssueBound + HeadLoad);
  assign idle_ok = busy == (count_q != '0);
  assign pending_ok = next_pending == (inflight_q && count_q > CountWidth'(1));

  // Legal stimulus: fresh names, one S1 push per cycle, MSHR indices in range,
  // and issue of an eligible head only, within the bound
  logic stimulus_legal;

  assign stimulus_legal = (!issue_i || (eligible && !inflight_q)) && fresh_o &&
      !(push_i && requeue) && (issue_i || !eligible || ready_wait_q < WaitWidth'(IssueBound)) &&
      push_wait_idx_i < MshrIdxWidth'(NumMshrs);

`ifdef FORMAL
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  // The proof reads immediate assertions only
  always_comb begin
    assume (rst_ni == !init_q);
    if (rst_ni) begin
      assume (stimulus_legal);
      assert (order_ok);
      assert (rotate_ok);
      assert (once_ok);
      assert (ready_ok);
      assert (bound_ok);
      assert (idle_ok);
      assert (pending_ok);
    end
  end
`else
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assume property (stimulus_legal)
  else $error("illegal stimulus");

  assert property (head_valid |-> count_q != '0 && head_name == names_q[0] &&
                   head.wait_any == any_q[0] && (head.wait_any || head.wait_idx == idx_q[0]))
  else $error("head is read %0d, expected %0d", head_name, names_q[0]);
  assert property (rotate |-> count_q > CountWidth'(1) && !inflight_q && !any_q[0] &&
                   mshr_full_i[idx_q[0]] && !push)
  else $error("read %0d sent to the tail while it could issue", names_q[0]);
  assert property (head_leave && !requeue |-> inside_q[names_q[0]])
  else $error("read %0d left twice", names_q[0]);
  assert property (head_valid && (head.wait_any || !mshr_full_i[head.wait_idx]) |-> head_ready_o)
  else $error("head read %0d can issue but is not offered", head_name);
  assert property (reserved_wait_q <= (WaitWidth + 1)'(IssueBound + HeadLoad))
  else $error("reserved head read %0d waited %0d cycles", names_q[0], reserved_wait_q);
  assert property (busy == (count_q != '0))
  else $error("busy %0b with %0d reads waiting", busy, count_q);
  assert property (next_pending == (inflight_q && count_q > CountWidth'(1)))
  else $error("next read pending %0b with %0d reads waiting", next_pending, count_q);
`endif

endmodule
