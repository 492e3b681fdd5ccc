// Random misses, merges, fill passes, victims and memory traffic through the MSHR properties
module hyd_mshr_tb;
  import hyd_pkg::*;

  localparam hyd_cfg_t Cfg = HydReducedCfg;
  localparam int unsigned Mshrs = Cfg.NumMshrs;
  localparam int unsigned IdxBits = $clog2(Mshrs);
  localparam int unsigned NumBanks = BanksPerSlice;
  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumPhases = 40;
  localparam int unsigned PhaseCycles = 1000;

  logic clk;
  logic rst_n;
  logic [NumBanks-1:0] op_valid;
  logic [NumBanks-1:0][1:0] op_line;
  logic [NumBanks-1:0] op_write;
  logic [NumBanks-1:0] op_full;
  logic [NumBanks-1:0][PortIdWidth-1:0] op_port;
  logic [NumBanks-1:0] pass_issue;
  logic [NumBanks-1:0] victim;
  logic [NumBanks-1:0][1:0] victim_line;
  logic [NumBanks-1:0] victim_full;
  logic fill_ready;
  logic fill_beat_valid;
  logic [IdxBits-1:0] fill_beat_idx;
  logic fill_beat_half;
  logic wb_ready;
  logic wb_done;
  logic [NumPorts-1:0] rsp_pop;
  logic [NumBanks-1:0] op_legal;
  logic [NumBanks-1:0] pass_valid;
  logic [NumBanks-1:0] reserve_ok;
  logic fill_valid;
  logic [Mshrs-1:0][1:0] fill_owed;
  logic wb_valid;
  logic wb_owed;
  logic [NumPorts-1:0] rsp_held;

  hyd_mshr_prop #(
      .Mshrs     (Mshrs),
      .WbbEntries(Cfg.NumWbbEntries)
  ) u_prop (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .op_valid_i       (op_valid),
      .op_line_i        (op_line),
      .op_write_i       (op_write),
      .op_full_i        (op_full),
      .op_port_i        (op_port),
      .pass_issue_i     (pass_issue),
      .victim_i         (victim),
      .victim_line_i    (victim_line),
      .victim_full_i    (victim_full),
      .fill_ready_i     (fill_ready),
      .fill_beat_valid_i(fill_beat_valid),
      .fill_beat_idx_i  (fill_beat_idx),
      .fill_beat_half_i (fill_beat_half),
      .wb_ready_i       (wb_ready),
      .wb_done_i        (wb_done),
      .rsp_pop_i        (rsp_pop),
      .op_legal_o       (op_legal),
      .pass_valid_o     (pass_valid),
      .reserve_ok_o     (reserve_ok),
      .fill_valid_o     (fill_valid),
      .fill_owed_o      (fill_owed),
      .wb_valid_o       (wb_valid),
      .wb_owed_o        (wb_owed),
      .rsp_held_o       (rsp_held)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Any owed fill beat, picked from a random start
  task automatic draw_fill_beat(int unsigned percent);
    int unsigned first;
    fill_beat_valid = 1'b0;
    fill_beat_idx   = '0;
    fill_beat_half  = 1'b0;
    if (($urandom % 100) >= percent) begin
      return;
    end
    first = $urandom % (2 * Mshrs);
    for (int unsigned step = 0; step < 2 * Mshrs; step++) begin
      int unsigned pick = (first + step) % (2 * Mshrs);
      if (fill_owed[pick/2][pick%2]) begin
        fill_beat_valid = 1'b1;
        fill_beat_idx   = IdxBits'(pick / 2);
        fill_beat_half  = 1'(pick % 2);
        break;
      end
    end
  endtask

  // Stimulus. A fill pass takes a bank for two cycles, so requests are offered
  // first and a pass issues only into a free cycle.
  int unsigned ops;
  int unsigned passes;
  int unsigned victims;
  int unsigned op_percent;
  int unsigned pass_percent;
  int unsigned memory_percent;

  initial begin
    rst_n = 1'b0;
    op_valid = '0;
    op_line = '0;
    op_write = '0;
    op_full = '0;
    op_port = '0;
    pass_issue = '0;
    victim = '0;
    victim_line = '0;
    victim_full = '0;
    fill_ready = 1'b0;
    fill_beat_valid = 1'b0;
    fill_beat_idx = '0;
    fill_beat_half = 1'b0;
    wb_ready = 1'b0;
    wb_done = 1'b0;
    rsp_pop = '0;
    ops = 0;
    passes = 0;
    victims = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      op_percent = 5 + ($urandom % 96);
      pass_percent = 5 + ($urandom % 96);
      memory_percent = 5 + ($urandom % 96);
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        pass_issue = '0;
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          op_line[bank] = 2'($urandom);
          op_write[bank] = ($urandom % 3) == 0;
          op_full[bank] = 1'($urandom);
          op_port[bank] = PortIdWidth'($urandom);
          op_valid[bank] = ($urandom % 100) < op_percent;
          victim[bank] = 1'($urandom);
          victim_line[bank] = 2'($urandom);
          victim_full[bank] = ($urandom % 4) != 0;
        end
        #0;
        op_valid = op_valid & op_legal;
        #0;
        for (int unsigned bank = 0; bank < NumBanks; bank++) begin
          pass_issue[bank] = pass_valid[bank] && reserve_ok[bank] &&
              ($urandom % 100) < pass_percent &&
              !op_valid[bank];
        end
        #0;
        if (!u_prop.stimulus_legal) begin
          op_valid = '0;
        end
        fill_ready = ($urandom % 100) < memory_percent;
        draw_fill_beat(memory_percent);
        wb_ready = ($urandom % 100) < memory_percent;
        wb_done  = wb_owed && ($urandom % 100) < memory_percent;
        for (int unsigned port = 0; port < NumPorts; port++) begin
          rsp_pop[port] = rsp_held[port] && ($urandom % 100) < 60;
        end
        ops += $countones(op_valid);
        passes += $countones(pass_issue);
        victims += $countones(u_prop.wbb_write);
        @(negedge clk);
      end
    end

    // Drain
    op_valid   = '0;
    pass_issue = '0;
    for (int unsigned cycle = 0; cycle < 2000; cycle++) begin
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        pass_issue[bank] = pass_valid[bank] && reserve_ok[bank];
      end
      fill_ready = 1'b1;
      draw_fill_beat(100);
      wb_ready = 1'b1;
      wb_done  = wb_owed;
      rsp_pop  = rsp_held;
      @(negedge clk);
    end
    if (!u_prop.mshr_idle || !u_prop.wbb_idle) begin
      $error("MSHR file or write-back buffer not idle after the drain");
    end
    $display("%0d requests, %0d fill passes, %0d victims", ops, passes, victims);
    $display("PASS mshr_properties");
    $finish;
  end

endmodule
