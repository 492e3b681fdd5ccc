// Random accesses to both sub-banks of a data array against a model of each word
module data_sub_bank_bench
  import hyd_pkg::*;
#(
    parameter hyd_cfg_t Cfg = HydArrayCfg,
    parameter string Name = "data_sub_banks",
    parameter int Cycles = 4000
) (
    input  logic clk_i,
    input  logic start_i,
    output logic done_o
);

  localparam int SubBanks = hyd_slice_pkg::SubBanks;
  localparam int Depth = Cfg.SetsPerSlice / 2 * Cfg.NumWays / SubBanks;
  localparam int IndexBits = $clog2(Depth);
  localparam int PoolSize = 8;

  typedef enum {
    WordClean,
    WordSingle,
    WordDouble
  } word_state_e;

  logic rst_n;
  logic [SubBanks-1:0] req;
  logic [SubBanks-1:0] we;
  logic [SubBanks-1:0][IndexBits-1:0] index;
  logic [SubBanks-1:0][WordsPerLine-1:0] word_we;
  logic [SubBanks-1:0][LineDataWidth-1:0] wdata;
  logic [SubBanks-1:0][WordsPerLine-1:0] wpoison;
  logic [SubBanks-1:0][1:0] inject;
  logic [LineDataWidth-1:0] rdata;
  logic [WordsPerLine-1:0] rsingle;
  logic [WordsPerLine-1:0] rdouble;

  hyd_data_array #(
      .Cfg(Cfg),
      .SubBanks(SubBanks)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (req),
      .we_i     (we),
      .index_i  (index),
      .word_we_i(word_we),
      .wdata_i  (wdata),
      .wpoison_i(wpoison),
      .inject_i (inject),
      .rdata_o  (rdata),
      .rsingle_o(rsingle),
      .rdouble_o(rdouble)
  );

  // Lines in use: both ends of each sub-bank and of its halves, so that rows
  // of macros and the sub-bank select are crossed
  int pool[PoolSize];

  // Model of every word of the lines in use
  logic [WordWidth-1:0] model_data[SubBanks][PoolSize][WordsPerLine];
  word_state_e model_state[SubBanks][PoolSize][WordsPerLine];
  bit model_known[SubBanks][PoolSize][WordsPerLine];

  int errors;
  int reads;
  int overlaps;

  // Expected read, checked in the cycle after the read
  typedef struct {
    bit valid;
    int sub;
    int line;
    logic [WordWidth-1:0] data[WordsPerLine];
    word_state_e state[WordsPerLine];
    bit known[WordsPerLine];
  } expect_t;

  expect_t pending;

  task automatic check_read();
    for (int word = 0; word < WordsPerLine; word++) begin
      if (!pending.known[word]) continue;
      case (pending.state[word])
        WordDouble: begin
          if (!rdouble[word]) begin
            errors++;
            $error("%s: sub-bank %0d line %0d word %0d: uncorrectable word read as good", Name,
                   pending.sub, pool[pending.line], word);
          end
        end
        default: begin
          if (rdata[word*WordWidth+:WordWidth] !== pending.data[word] || rdouble[word] ||
              (rsingle[word] !== (pending.state[word] == WordSingle))) begin
            errors++;
            $error("%s: sub-bank %0d line %0d word %0d: read %h single %b double %b, expected %h%s",
                   Name, pending.sub, pool[pending.line], word, rdata[word*WordWidth+:WordWidth],
                   rsingle[word], rdouble[word], pending.data[word],
                   (pending.state[word] == WordSingle) ? " with a corrected error" : "");
          end
        end
      endcase
    end
  endtask

  initial begin
    pool = '{0, 1, Depth / 4, Depth / 2 - 1, Depth / 2, 3 * Depth / 4 + 1, Depth - 2, Depth - 1};
    errors = 0;
    reads = 0;
    overlaps = 0;
    pending.valid = 1'b0;
    foreach (model_known[sub, line, word]) model_known[sub][line][word] = 1'b0;
    done_o = 1'b0;
    rst_n = 1'b0;
    req = '0;
    we = '0;
    index = '0;
    word_we = '0;
    wdata = '0;
    wpoison = '0;
    inject = '0;
    wait (start_i);
    @(negedge clk_i);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      int read_sub;
      @(negedge clk_i);
      if (pending.valid) check_read();
      pending.valid = 1'b0;

      // At most one read a cycle, and one access per sub-bank
      read_sub = ($urandom_range(1) == 0) ? $urandom_range(SubBanks - 1) : -1;
      req = '0;
      we = '0;
      word_we = '0;
      wpoison = '0;
      inject = '0;
      for (int sub = 0; sub < SubBanks; sub++) begin
        int line;
        line = $urandom_range(PoolSize - 1);
        index[sub] = IndexBits'(pool[line]);
        wdata[sub] = {
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom(),
          $urandom()
        };
        if (sub == read_sub) begin
          req[sub] = 1'b1;
          pending.valid = 1'b1;
          pending.sub = sub;
          pending.line = line;
          for (int word = 0; word < WordsPerLine; word++) begin
            pending.data[word]  = model_data[sub][line][word];
            pending.state[word] = model_state[sub][line][word];
            pending.known[word] = model_known[sub][line][word];
          end
          reads++;
        end else if ($urandom_range(2) != 0) begin
          int first;
          req[sub] = 1'b1;
          we[sub] = 1'b1;
          word_we[sub] = ($urandom_range(1) == 0) ? '1 : WordsPerLine'($urandom_range(255, 1));
          for (int word = 0; word < WordsPerLine; word++) begin
            wpoison[sub][word] = ($urandom_range(7) == 0);
          end
          first = -1;
          for (int word = WordsPerLine - 1; word >= 0; word--) begin
            if (word_we[sub][word]) first = word;
          end

          // An injected error never lands on a poisoned word, which would make
          // three flipped bits
          if ($urandom_range(5) == 0 && !wpoison[sub][first]) begin
            inject[sub] = 2'($urandom_range(2, 1));
          end
          for (int word = 0; word < WordsPerLine; word++) begin
            if (!word_we[sub][word]) continue;
            model_data[sub][line][word]  = wdata[sub][word*WordWidth+:WordWidth];
            model_known[sub][line][word] = 1'b1;
            if (wpoison[sub][word]) begin
              model_state[sub][line][word] = WordDouble;
            end else if (word == first && inject[sub] == 2'd1) begin
              model_state[sub][line][word] = WordSingle;
            end else if (word == first && inject[sub] == 2'd2) begin
              model_state[sub][line][word] = WordDouble;
            end else begin
              model_state[sub][line][word] = WordClean;
            end
          end
        end
      end
      if ($countones(req) > 1) overlaps++;
    end

    @(negedge clk_i);
    if (pending.valid) check_read();
    req = '0;
    if (overlaps == 0 || reads == 0) begin
      errors++;
      $error("%s: no cycle used two sub-banks", Name);
    end
    arrays_tb_pkg::report(Name, errors, $sformatf(
                          "(%0d reads, %0d cycles with two accesses)", reads, overlaps));
    done_o = 1'b1;
  end

endmodule
