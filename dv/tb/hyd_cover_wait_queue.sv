// Cover points of a bank's read wait queue, from its ports

module hyd_cover_wait_queue
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input logic push_requeue_i,
    input logic [Cfg.NumMshrs-1:0] mshr_full_i,
    input logic head_valid_i,
    input hyd_wait_entry_t head_i,
    input logic head_leave_i
);
  localparam int unsigned Depth = wait_queue_depth(Cfg);
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic enter;
  logic leave;
  logic head_blocked;
  logic [CountWidth-1:0] count_q;

  assign enter = push_i && !push_requeue_i;
  assign leave = head_leave_i && !(push_i && push_requeue_i);

  // Reads held, counted from the handshakes as the queue counts them
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(enter) - CountWidth'(leave);
    end
  end

  // A head that waits for a full MSHR goes to the tail when reads wait behind
  // it and S1 is not pushing, or when S1 turns it away again
  assign head_blocked = head_valid_i && !head_i.wait_any && mshr_full_i[head_i.wait_idx] &&
      (count_q > CountWidth'(1)) && !push_i;

  covergroup depth_cg @(posedge clk_i);
    wait_queue_high_water: coverpoint count_q iff (rst_ni) {
      bins reads_16 = {16};
      bins reads_64 = {64};
    }
  endgroup

  depth_cg depth_cov = new();

  default clocking @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  wait_queue_rotate: cover property (head_blocked || (push_i && push_requeue_i));
endmodule

bind hyd_wait_queue hyd_cover_wait_queue #(
    .Cfg(Cfg)
) u_cover (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push_i        (push_i),
    .push_requeue_i(push_requeue_i),
    .mshr_full_i   (mshr_full_i),
    .head_valid_i  (head_valid_o),
    .head_i        (head_o),
    .head_leave_i  (head_leave_i)
);
