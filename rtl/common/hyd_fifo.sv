// Flop FIFO with first-word fall-through
module hyd_fifo #(
    parameter int unsigned Depth = 4,
    parameter type T = logic
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       push_i,
    input  T                           data_i,
    output logic                       full_o,
    input  logic                       pop_i,
    output T                           data_o,
    output logic                       empty_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  T storage_q[Depth];
  logic [PtrWidth-1:0] read_ptr_q;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic push_accepted;
  logic pop_accepted;

  assign full_o  = (count_q == CountWidth'(Depth));
  assign empty_o = (count_q == '0);
  assign count_o = count_q;

  // Head by compare, so a depth that is not a power of two reads no entry past the end
  always_comb begin
    data_o = storage_q[0];
    for (int unsigned entry = 1; entry < Depth; entry++) begin
      if (read_ptr_q == PtrWidth'(entry)) begin
        data_o = storage_q[entry];
      end
    end
  end

  // A push into a full FIFO is taken only together with a pop
  assign push_accepted = push_i && (!full_o || pop_i);
  assign pop_accepted  = pop_i && !empty_o;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q <= '0;
      write_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (push_accepted) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop_accepted) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push_accepted && !pop_accepted) begin
        count_q <= count_q + 1'b1;
      end else if (!push_accepted && pop_accepted) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push_accepted) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (push_i && full_o |-> pop_i)
  else $error("hyd_fifo: push while full");
  assert property (pop_i |-> !empty_o)
  else $error("hyd_fifo: pop while empty");

  // When Depth + 1 is a power of two the count cannot pass the depth, and lint
  // rejects the comparison as constant
  if ((2 ** CountWidth) - 1 > Depth) begin : gen_count_check
    assert property (count_q <= CountWidth'(Depth))
    else $error("hyd_fifo: count past depth");
  end
`endif

endmodule
