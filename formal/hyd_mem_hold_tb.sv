// Random fills and write-backs over a few lines through the fill hold properties
module hyd_mem_hold_tb;
  import hyd_pkg::*;

  localparam int unsigned TrackerEntries = 4;
  localparam int unsigned NumLines = 4;
  localparam int unsigned NumPhases = 30;
  localparam int unsigned PhaseCycles = 1000;

  logic clk;
  logic rst_n;
  logic fill_valid;
  hyd_fill_req_t fill_req;
  logic wb_valid;
  hyd_wb_req_t wb;
  logic aw_ready;
  logic w_ready;
  logic ar_ready;
  logic b_valid;
  logic [1:0] b_resp;
  logic r_valid;
  logic [MemIdWidth-1:0] r_id;
  logic r_last;
  logic r_ready;
  logic ar_taken;
  logic [MemIdWidth-1:0] ar_id;
  logic track;
  logic [LineAddrWidth-1:0] line;
  logic fill_ready;
  logic wb_ready;
  logic b_ready;
  logic b_allowed;

  hyd_mem_hold_prop #(
      .TrackerEntries(TrackerEntries)
  ) u_prop (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .fill_req_valid_i(fill_valid),
      .fill_req_i      (fill_req),
      .wb_valid_i      (wb_valid),
      .wb_i            (wb),
      .aw_ready_i      (aw_ready),
      .w_ready_i       (w_ready),
      .ar_ready_i      (ar_ready),
      .b_valid_i       (b_valid),
      .b_resp_i        (b_resp),
      .r_valid_i       (r_valid),
      .r_id_i          (r_id),
      .r_last_i        (r_last),
      .track_i         (track),
      .line_i          (line),
      .fill_req_ready_o(fill_ready),
      .wb_ready_o      (wb_ready),
      .b_ready_o       (b_ready),
      .r_ready_o       (r_ready),
      .ar_taken_o      (ar_taken),
      .ar_id_o         (ar_id),
      .b_allowed_o     (b_allowed)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic fill_taken_q;
  logic wb_taken_q;
  logic b_taken_q;
  logic r_taken_q;

  always @(posedge clk) begin
    fill_taken_q <= fill_valid && fill_ready;
    wb_taken_q <= wb_valid && wb_ready;
    b_taken_q <= b_valid && b_ready;
    r_taken_q <= r_valid && r_ready;
  end

  // Memory reads: issued IDs wait in order for their two beats
  localparam int unsigned NumMshrs = 1 << MshrIdxWidth;

  logic [MemIdWidth-1:0] reads[$];
  logic [NumMshrs-1:0] mshr_busy;
  logic [NumMshrs-1:0][LineAddrWidth-1:0] mshr_line;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
    end else if (ar_taken) begin
      reads.push_back(ar_id);
    end
  end

  // A few lines, so fills and write-backs of one line meet often
  logic [NumLines-1:0][LineAddrWidth-1:0] lines;

  function automatic logic [LineAddrWidth-1:0] pick_line();
    return lines[$urandom%NumLines];
  endfunction

  // A slice fetches a line with one MSHR at a time, and writes back no line
  // that it is fetching
  function automatic logic fetching(logic [LineAddrWidth-1:0] candidate);
    for (int unsigned mshr = 0; mshr < NumMshrs; mshr++) begin
      if (mshr_busy[mshr] && mshr_line[mshr] == candidate) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One cycle of the slice and the memory
  int unsigned fills;
  int unsigned writes;

  task automatic drive_cycle(int unsigned fill_percent, int unsigned wb_percent,
                             int unsigned ready_percent, int unsigned b_percent);
    logic [LineAddrWidth-1:0] next_line;
    logic [ MshrIdxWidth-1:0] mshr;

    // An MSHR is busy from its fill request to the last beat of its data
    if (!fill_valid || fill_taken_q) begin
      mshr = MshrIdxWidth'($urandom);
      next_line = pick_line();
      fill_valid = ($urandom % 100) < fill_percent && !mshr_busy[mshr] && !fetching(next_line);
      fill_req = '{line: next_line, mshr: mshr};
      if (fill_valid) begin
        mshr_busy[mshr] = 1'b1;
        mshr_line[mshr] = next_line;
        fills++;
      end
    end

    if (!wb_valid || wb_taken_q) begin
      next_line = pick_line();
      wb_valid  = ($urandom % 100) < wb_percent && !fetching(next_line);
      wb.line   = next_line;
      wb.mask   = {$urandom, $urandom} | LineMaskWidth'(1);
      wb.poison = '0;
      for (int word = 0; word < LineDataWidth / 32; word++) begin
        wb.data[word*32+:32] = $urandom;
      end
      writes += wb_valid;
    end

    if (!b_valid || b_taken_q) begin
      b_valid = b_allowed && ($urandom % 100) < b_percent;
      b_resp  = (($urandom % 8) == 0) ? RespSlverr : RespOkay;
    end

    if (r_taken_q) begin
      if (r_last) begin
        mshr_busy[r_id[MshrIdxWidth-1:0]] = 1'b0;
        void'(reads.pop_front());
      end
      r_last = !r_last;
    end
    r_valid = reads.size() != 0 && ($urandom % 100) < ready_percent;
    r_id = (reads.size() != 0) ? reads[0] : '0;

    aw_ready = ($urandom % 100) < ready_percent;
    w_ready = ($urandom % 100) < ready_percent;
    ar_ready = ($urandom % 100) < ready_percent;
    track = 1'($urandom);
    @(negedge clk);
  endtask

  // Stimulus
  initial begin
    rst_n = 1'b0;
    fill_valid = 1'b0;
    fill_req = '0;
    wb_valid = 1'b0;
    wb = '0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    ar_ready = 1'b0;
    b_valid = 1'b0;
    b_resp = '0;
    r_valid = 1'b0;
    r_id = '0;
    r_last = 1'b0;
    track = 1'b0;
    mshr_busy = '0;
    fills = 0;
    writes = 0;
    for (int unsigned index = 0; index < NumLines; index++) begin
      lines[index] = LineAddrWidth'({$urandom, $urandom});
    end
    line = lines[$urandom%NumLines];
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Rates change by phase, so the tracker fills and B comes late in some
    for (int unsigned phase = 0; phase < NumPhases; phase++) begin
      automatic int unsigned fill_percent = 10 + ($urandom % 91);
      automatic int unsigned wb_percent = 10 + ($urandom % 91);
      automatic int unsigned ready_percent = 20 + ($urandom % 81);
      automatic int unsigned b_percent = (phase % 3 == 0) ? 5 : 20 + ($urandom % 81);
      for (int unsigned cycle = 0; cycle < PhaseCycles; cycle++) begin
        drive_cycle(fill_percent, wb_percent, ready_percent, b_percent);
      end
    end

    // Drain
    repeat (200) drive_cycle(0, 0, 100, 100);
    if (fill_valid || wb_valid || reads.size() != 0) begin
      $error("requests still open after the drain");
    end
    $display("%0d fills, %0d write-backs", fills, writes);
    $display("PASS mem_hold_properties");
    $finish;
  end

endmodule
