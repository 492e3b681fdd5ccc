// Random marks, clears and searches of one bank's dirty vector against a linear search
module dirty_vec_bench
  import hyd_pkg::*;
  import throttle_tb_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter string Name = "dirty_vec",
    parameter int Cycles = 20000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o
);

  localparam int BankSets = Cfg.SetsPerSlice / 2;
  localparam int SetBits = $clog2(BankSets);

  typedef struct {
    int start;
    int expect_set;
    int asked;
  } query_t;

  logic rst_n;
  logic mark;
  logic [SetBits-1:0] mark_set;
  logic clear;
  logic [SetBits-1:0] clear_set;
  logic find;
  logic [SetBits-1:0] find_start;
  logic result_valid;
  logic result_found;
  logic [SetBits-1:0] result_set;
  logic any;

  hyd_dirty_vec #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .mark_i        (mark),
      .mark_set_i    (mark_set),
      .clear_i       (clear),
      .clear_set_i   (clear_set),
      .find_i        (find),
      .find_start_i  (find_start),
      .result_valid_o(result_valid),
      .result_found_o(result_found),
      .result_set_o  (result_set),
      .any_o         (any)
  );

  dirty_vec_model model;
  query_t queries[$];
  int errors;
  int found_count;
  int empty_count;
  int cycle;

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("%s: cycle %0d: %s", Name, cycle, text);
  endfunction

  // Marks come in clusters, as dirty lines do in a few page colors
  function automatic int pick_set(int phase);
    if (phase == 0) return $urandom_range(0, BankSets - 1);
    return (BankSets - BankSets / 8) + $urandom_range(0, BankSets / 8 - 1);
  endfunction

  initial begin
    model = new(BankSets);
    errors = 0;
    found_count = 0;
    empty_count = 0;
    done_o = 1'b0;
    rst_n = 1'b0;
    mark = 1'b0;
    clear = 1'b0;
    find = 1'b0;
    mark_set = '0;
    clear_set = '0;
    find_start = '0;
    cycle = 0;
    wait (start_i);
    repeat (3) @(posedge clk_i);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      automatic int phase = (cycle / 2000) % 3;
      @(posedge clk_i);
      #1;

      // Answers of queries made two cycles ago
      if (result_valid) begin
        query_t query;
        if (queries.size() == 0) begin
          error("answer without a query");
        end else begin
          query = queries.pop_front();
          if (query.expect_set < 0) begin
            empty_count++;
            if (result_found)
              error($sformatf("start %0d: found %0d, none marked", query.start, result_set));
          end else begin
            found_count++;
            if (!result_found || int'(result_set) != query.expect_set) begin
              error($sformatf(
                    "start %0d: found %0b set %0d, expected %0d",
                    query.start,
                    result_found,
                    result_set,
                    query.expect_set
                    ));
            end
          end
        end
      end else if (queries.size() != 0 && queries[0].asked + 2 <= cycle) begin
        error("query not answered after two cycles");
      end
      if (any != model.any()) error($sformatf("any %0b", any));

      // Reset in mid-traffic
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        mark  = 1'b0;
        clear = 1'b0;
        find  = 1'b0;
        queries.delete();
        model.clear();
        @(posedge clk_i);
        #1 rst_n = 1'b1;
        continue;
      end

      // A query sees the marks before this cycle's writes
      find = $urandom_range(0, 99) < 70;
      if (find) begin
        query_t query;
        query.start = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(0, BankSets - 1);
        query.expect_set = model.find(query.start);
        query.asked = cycle;
        find_start = SetBits'(query.start);
        queries.push_back(query);
      end

      mark = $urandom_range(0, 99) < (phase == 2 ? 10 : 30);
      clear = $urandom_range(0, 99) < 30;
      mark_set = SetBits'(pick_set(phase));
      clear_set = ($urandom_range(0, 3) == 0) ? mark_set : SetBits'(pick_set(phase));
      if (clear) model.marks[clear_set] = 1'b0;
      if (mark) model.marks[mark_set] = 1'b1;
    end

    if (found_count == 0 || empty_count == 0) error("searches never found or never missed");
    tb_results::report(Name, errors, $sformatf(
                       "(%0d found, %0d with none marked)", found_count, empty_count));
    // Park the unit so that held inputs do not run on while other benches finish
    rst_n  = 1'b0;
    done_o = 1'b1;
  end

endmodule
