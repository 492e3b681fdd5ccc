// S0 lookups and set clears in one tag sub-bank beside S2 fill writes in the other,
// against a model of the tags and line states
module tag_sub_bank_bench
  import hyd_pkg::*;
  import hyd_slice_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter string Name = "tag_sub_banks",
    parameter int Cycles = 4000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o
);

  localparam int NumWays = Cfg.NumWays;
  localparam int BankSets = Cfg.SetsPerSlice / 2;
  localparam int SetBits = $clog2(BankSets);
  localparam int EntryWidth = tag_bits(Cfg) + 1;
  localparam int PoolSize = 8;

  logic rst_n;
  logic lookup;
  logic init;
  logic [SetBits-1:0] set;
  logic tag_we;
  logic state_we;
  logic [SetBits-1:0] write_set;
  logic [$clog2(NumWays)-1:0] tag_way;
  logic [EntryWidth-1:0] tag_entry;
  logic inject;
  logic [NumWays-1:0] state_mask;
  hyd_way_state_t [NumWays-1:0] state_in;
  logic [NumWays-1:0][EntryWidth-1:0] tags_out;
  hyd_way_state_t [NumWays-1:0] state_out;

  hyd_tag_arrays #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .lookup_i    (lookup),
      .init_i      (init),
      .set_i       (set),
      .tag_we_i    (tag_we),
      .state_we_i  (state_we),
      .write_set_i (write_set),
      .tag_way_i   (tag_way),
      .tag_entry_i (tag_entry),
      .inject_i    (inject),
      .state_mask_i(state_mask),
      .state_i     (state_in),
      .tag_o       (tags_out),
      .state_o     (state_out)
  );

  // Sets in use, in both sub-banks (set bit 0) and at both ends of the bank
  int pool[PoolSize];

  logic [EntryWidth-1:0] model_tag[PoolSize][NumWays];
  hyd_way_state_t model_state[PoolSize][NumWays];
  bit tag_known[PoolSize][NumWays];
  bit state_known[PoolSize][NumWays];

  int errors;
  int lookups;
  int overlaps;

  typedef struct {
    bit valid;
    int line;
    logic [EntryWidth-1:0] tag[NumWays];
    hyd_way_state_t state[NumWays];
    bit tag_known[NumWays];
    bit state_known[NumWays];
  } expect_t;

  expect_t pending;

  function automatic hyd_way_state_t cleared_state();
    hyd_way_state_t state;
    state = '{valid: 1'b0, dirty: 1'b0, stash: 1'b0, owner: '0, rrpv: '1, parity: 1'b0};
    state.parity = ^{state.valid, state.dirty, state.stash, state.owner, state.rrpv};
    return state;
  endfunction

  task automatic check_lookup();
    for (int way = 0; way < NumWays; way++) begin
      if (pending.tag_known[way] && tags_out[way] !== pending.tag[way]) begin
        errors++;
        $error("%s: set %0d way %0d: tag %h, expected %h", Name, pool[pending.line], way,
               tags_out[way], pending.tag[way]);
      end
      if (pending.state_known[way] && state_out[way] !== pending.state[way]) begin
        errors++;
        $error("%s: set %0d way %0d: line state %h, expected %h", Name, pool[pending.line], way,
               state_out[way], pending.state[way]);
      end
    end
  endtask

  initial begin
    pool = '{0, 1, 2, 3, BankSets / 2, BankSets / 2 + 1, BankSets - 2, BankSets - 1};
    errors = 0;
    lookups = 0;
    overlaps = 0;
    pending.valid = 1'b0;
    foreach (tag_known[line, way]) begin
      tag_known[line][way]   = 1'b0;
      state_known[line][way] = 1'b0;
    end
    done_o = 1'b0;
    rst_n = 1'b0;
    lookup = 1'b0;
    init = 1'b0;
    set = '0;
    tag_we = 1'b0;
    state_we = 1'b0;
    write_set = '0;
    tag_way = '0;
    tag_entry = '0;
    inject = '0;
    state_mask = '0;
    state_in = '0;
    wait (start_i);
    @(negedge clk_i);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int line;
      int write_line;
      int choice;
      @(negedge clk_i);
      if (pending.valid) check_lookup();
      pending.valid = 1'b0;

      // S0: a lookup, now and then a set clear, or nothing
      choice = $urandom_range(15);
      lookup = choice < 8;
      init = choice == 8;
      line = $urandom_range(PoolSize - 1);
      set = SetBits'(pool[line]);
      if (lookup) begin
        pending.valid = 1'b1;
        pending.line  = line;
        for (int way = 0; way < NumWays; way++) begin
          pending.tag[way] = model_tag[line][way];
          pending.state[way] = model_state[line][way];
          pending.tag_known[way] = tag_known[line][way];
          pending.state_known[way] = state_known[line][way];
        end
        lookups++;
      end

      // S2: a tag write in the other sub-bank while S0 is busy, and a line-state
      // write except beside a set clear
      do begin
        write_line = $urandom_range(PoolSize - 1);
      end while ((lookup || init) && (pool[write_line] % 2 == pool[line] % 2));
      write_set = SetBits'(pool[write_line]);
      tag_we = $urandom_range(1) == 0;
      state_we = !init && ($urandom_range(2) == 0);
      tag_way = $urandom_range(NumWays - 1);
      tag_entry = {$urandom(), $urandom()};
      inject = $urandom_range(7) == 0;
      state_mask = NumWays'($urandom());
      for (int way = 0; way < NumWays; way++) begin
        state_in[way] = hyd_way_state_t'($urandom());
      end
      if (tag_we && (lookup || init)) overlaps++;

      // Model, after the read of this cycle
      if (init) begin
        for (int way = 0; way < NumWays; way++) begin
          model_tag[line][way]   = '0;
          model_state[line][way] = cleared_state();
          tag_known[line][way]   = 1'b1;
          state_known[line][way] = 1'b1;
        end
      end
      if (tag_we) begin
        model_tag[write_line][tag_way] = tag_entry ^ EntryWidth'(inject);
        tag_known[write_line][tag_way] = 1'b1;
      end
      if (state_we) begin
        for (int way = 0; way < NumWays; way++) begin
          if (state_mask[way]) begin
            model_state[write_line][way] = state_in[way];
            state_known[write_line][way] = 1'b1;
          end
        end
      end
    end

    @(negedge clk_i);
    if (pending.valid) check_lookup();
    lookup = 1'b0;
    init = 1'b0;
    tag_we = 1'b0;
    state_we = 1'b0;
    if (overlaps == 0 || lookups == 0) begin
      errors++;
      $error("%s: no cycle used both tag sub-banks", Name);
    end
    arrays_tb_pkg::report(Name, errors, $sformatf(
                          "(%0d lookups, %0d cycles with two accesses)", lookups, overlaps));
    done_o = 1'b1;
  end

endmodule
