// Random pushes and pops through the FIFO properties at depths 2 and 3
module hyd_fifo_tb;

  localparam int unsigned Width = 8;
  localparam int unsigned NumFifos = 2;
  localparam int unsigned NumPhases = 40;
  localparam int unsigned PhaseCycles = 500;

  logic clk;
  logic rst_n;
  logic [NumFifos-1:0] push;
  logic [NumFifos-1:0][Width-1:0] data;
  logic [NumFifos-1:0] pop;
  logic [NumFifos-1:0] track;
  logic [NumFifos-1:0] full;
  logic [NumFifos-1:0] empty;

  for (genvar fifo = 0; fifo < NumFifos; fifo++) begin : gen_fifo
    hyd_fifo_prop #(
        .Depth(fifo + 2),
        .Width(Width)
    ) u_prop (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .push_i (push[fifo]),
        .data_i (data[fifo]),
        .pop_i  (pop[fifo]),
        .track_i(track[fifo]),
        .full_o (full[fifo]),
        .empty_o(empty[fifo])
    );
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stimulus
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned pushes;
  int unsigned pops;

  initial begin
    rst_n = 1'b0;
    push = '0;
    data = '0;
    pop = '0;
    track = '0;
    pushes = 0;
    pops = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Rates change by phase, so both FIFOs run full and run dry
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      push_percent = 10 + ($urandom % 91);
      pop_percent  = 10 + ($urandom % 91);
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        for (int unsigned fifo = 0; fifo < NumFifos; fifo++) begin
          pop[fifo]   = !empty[fifo] && ($urandom % 100) < pop_percent;
          push[fifo]  = (!full[fifo] || pop[fifo]) && ($urandom % 100) < push_percent;
          data[fifo]  = Width'($urandom);
          track[fifo] = ($urandom % 4) == 0;
          pushes += push[fifo];
          pops += pop[fifo];
        end
        @(negedge clk);
      end
    end

    push = '0;
    pop  = '0;
    repeat (2) @(negedge clk);
    $display("%0d pushes, %0d pops", pushes, pops);
    $display("PASS fifo_properties");
    $finish;
  end

endmodule
