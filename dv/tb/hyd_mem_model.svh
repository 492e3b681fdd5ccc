// Memory behind the cache: one store shared by every memory port slave

class hyd_dram;
  line_data_t data[line_t];
  bit [WordsPerLine-1:0] poison[line_t];
  int unsigned seed;

  // Injected errors by line: response of the next reads or writes
  bit [1:0] read_err[line_t];
  int read_err_count[line_t];
  bit [1:0] write_err[line_t];

  // Per line activity, used to classify reads as hits
  longint last_ar[line_t];
  int reads_pending[line_t];
  int writes_pending[line_t];
  bit partial_strobe_ok[line_t];

  function new(int unsigned seed_value = 32'h5eed);
    seed = seed_value;
  endfunction

  // Contents of a line that was never written
  function line_data_t initial_line(line_t line);
    line_data_t d;
    for (int w = 0; w < WordsPerLine; w++) begin
      bit [63:0] x;
      x = {24'(line), 3'(w), 5'h11, seed} ^ 64'h9e37_79b9_7f4a_7c15;
      x = x ^ (x >> 29);
      x = x * 64'hbf58_476d_1ce4_e5b9;
      x = x ^ (x >> 32);
      d[w*64+:64] = x;
    end
    return d;
  endfunction

  function line_data_t read_line(line_t line);
    if (data.exists(line)) return data[line];
    return initial_line(line);
  endfunction

  function bit [WordsPerLine-1:0] read_poison(line_t line);
    if (poison.exists(line)) return poison[line];
    return '0;
  endfunction

  function void write_line(line_t line, line_data_t d, bit [LineMaskWidth-1:0] mask,
                           bit [WordsPerLine-1:0] word_poison, bit [WordsPerLine-1:0] word_touched);
    line_data_t cur;
    bit [WordsPerLine-1:0] p;
    cur = read_line(line);
    for (int b = 0; b < LineBytes; b++) if (mask[b]) cur[b*8+:8] = d[b*8+:8];
    data[line] = cur;
    p = read_poison(line);
    for (int w = 0; w < WordsPerLine; w++) if (word_touched[w]) p[w] = word_poison[w];
    poison[line] = p;
  endfunction

  function void inject_read_error(line_t line, bit [1:0] resp, int count = 1);
    read_err[line] = resp;
    read_err_count[line] = count;
  endfunction

  function bit [1:0] take_read_error(line_t line);
    if (!read_err.exists(line)) return RespOkay;
    if (read_err_count[line] <= 0) return RespOkay;
    read_err_count[line]--;
    return read_err[line];
  endfunction

  // A fill read of the line issued since the given cycle
  function bit line_was_fetched(line_t line, longint from_cycle);
    return last_ar.exists(line) && last_ar[line] >= from_cycle;
  endfunction
endclass

typedef struct {
  bit [MemIdWidth-1:0] id;
  line_t line;
  longint ready_cycle;
  int unsigned beat;
  line_data_t data;
  bit [WordsPerLine-1:0] poison;
  bit [1:0] resp;
} hyd_mem_read_t;

typedef struct {
  bit [MemIdWidth-1:0] id;
  line_t line;
  bit [1:0] resp;
  longint ready_cycle;
} hyd_mem_b_t;

typedef struct {
  bit [MemIdWidth-1:0] id;
  line_t line;
} hyd_mem_aw_t;

typedef struct {
  beat_t data;
  strb_t strb;
  bit [MemUserWidth-1:0] user;
  bit last;
} hyd_mem_wbeat_t;

class hyd_mem_slave;
  virtual hyd_mem_if vif;
  hyd_dram dram;
  int port;

  // Knobs
  int unsigned latency = 60;
  int unsigned latency_jitter = 0;
  // Cycles from the last W beat of a write to its B, drawn alike; off (negative) means the
  // read latency above applies to writes as well
  int write_latency = -1;
  int unsigned write_latency_jitter = 0;
  int unsigned ar_ready_percent = 100;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned r_valid_percent = 100;
  int unsigned b_valid_percent = 100;
  bit r_interleave = 0;
  bit r_reorder = 1;
  bit w_hold = 0;

  // State
  hyd_mem_read_t reads[$];
  hyd_mem_aw_t aws[$];
  hyd_mem_wbeat_t wbeats[$];
  hyd_mem_b_t bs[$];
  int r_current;
  int b_current;
  bit r_locked;
  int r_locked_index;

  // Limits of the specification
  int unsigned max_writes_outstanding = 64;
  int unsigned max_reads_per_slice = 32;
  bit check_ready_high;
  int unsigned writes_outstanding;

  // RREADY or BREADY may drop only while a run of error responses has filled the port's
  // error queue. The queue is not visible here, so a drop is allowed for this many cycles
  // after the last error response the port took.
  int unsigned ready_drop_window = 16;
  longint last_error_cycle;

  // Counters
  longint ar_count;
  longint aw_count;
  longint r_beats;
  longint w_beats;
  longint b_count;
  longint partial_writes;
  longint unexpected_partial;
  int unsigned max_slice_reads;
  longint busy_w_cycles;
  longint r_error_beats;
  longint b_errors;
  longint r_ready_low;
  longint b_ready_low;

  function new(int port_index, hyd_dram store);
    port = port_index;
    dram = store;
    r_current = -1;
    b_current = -1;
  endfunction

  function void reset();
    reads.delete();
    aws.delete();
    wbeats.delete();
    bs.delete();
    r_current = -1;
    b_current = -1;
    r_locked = 0;
    writes_outstanding = 0;
    check_ready_high = 0;
    last_error_cycle = -1;
    dram.reads_pending.delete();
    dram.writes_pending.delete();
    vif.rsp <= '0;
  endfunction

  function int unsigned draw_latency();
    if (latency_jitter == 0) return latency;
    return latency + $urandom_range(latency_jitter, 0);
  endfunction

  function int unsigned draw_write_latency();
    if (write_latency < 0) return draw_latency();
    if (write_latency_jitter == 0) return write_latency;
    return write_latency + $urandom_range(write_latency_jitter, 0);
  endfunction

  // Checks every address beat against the memory-port rules
  function void check_ax(string channel, hyd_mem_ax_t ax);
    int unsigned id_slice;
    int unsigned addr_slice;
    if (ax.len != 1 || ax.size != 5 || ax.burst != BurstIncr || ax.addr[5:0] != 0) begin
      tb_error($sformatf(
               "memory port %0d %s is not a 64-byte INCR burst: addr %010h len %0d size %0d burst %0d",
               port,
               channel,
               ax.addr,
               ax.len,
               ax.size,
               ax.burst
               ));
    end
    id_slice   = ax.id[MemIdWidth-1:MshrIdxWidth];
    addr_slice = slice_of(ax.addr);
    if (id_slice != addr_slice) begin
      tb_error($sformatf(
               "memory port %0d %s id %02h names slice %0d, address %010h is in slice %0d",
               port,
               channel,
               ax.id,
               id_slice,
               ax.addr,
               addr_slice
               ));
    end
    if (addr_slice / SlicesPerMem != port) begin
      tb_error($sformatf(
               "memory port %0d %s address %010h belongs to slice %0d",
               port,
               channel,
               ax.addr,
               addr_slice
               ));
    end
    if (channel == "AW" && ax.id[MshrIdxWidth-1:0] != 0) begin
      tb_error($sformatf("memory port %0d AW id %02h has a nonzero low field", port, ax.id));
    end
  endfunction

  // Handshakes of the cycle that ends now
  function void sample ();
    hyd_mem_axi_req_t q;
    hyd_mem_axi_rsp_t s;
    q = vif.req;
    s = vif.rsp;

    if (q.ar_valid && s.ar_ready) begin
      hyd_mem_read_t rd;
      line_t line;
      line = q.ar.addr[AddrWidth-1:LineOffsetWidth];
      check_ax("AR", q.ar);
      foreach (reads[i]) begin
        if (reads[i].id == q.ar.id) begin
          tb_error($sformatf("memory port %0d AR id %02h reused while outstanding", port, q.ar.id));
        end
      end
      if (dram.writes_pending.exists(
              line
          ) && dram.writes_pending[line] > 0 && !(q.b_ready && s.b_valid)) begin
        tb_error($sformatf(
                 "memory port %0d AR of line %010h while a write of it awaits B", port, {line, 6'b0}
                 ));
      end
      rd.id = q.ar.id;
      rd.line = line;
      rd.ready_cycle = tb_cycle + draw_latency();
      rd.beat = 0;
      rd.data = dram.read_line(line);
      rd.poison = dram.read_poison(line);
      rd.resp = dram.take_read_error(line);
      reads.push_back(rd);
      begin
        int unsigned n;
        n = 0;
        foreach (reads[i])
        if (reads[i].id[MemIdWidth-1:MshrIdxWidth] == rd.id[MemIdWidth-1:MshrIdxWidth]) n++;
        if (n > max_slice_reads) max_slice_reads = n;
        if (n > max_reads_per_slice) begin
          tb_error($sformatf("memory port %0d: %0d reads of one slice outstanding", port, n));
        end
      end
      ar_count++;
      dram.last_ar[line] = tb_cycle;
      if (!dram.reads_pending.exists(line)) dram.reads_pending[line] = 0;
      dram.reads_pending[line]++;
    end

    if (s.r_valid && q.r_ready) begin
      r_beats++;
      if (s.r.resp[1]) begin
        r_error_beats++;
        last_error_cycle = tb_cycle;
      end
      reads[r_current].beat++;
      if (reads[r_current].beat == 2) begin
        dram.reads_pending[reads[r_current].line]--;
        reads.delete(r_current);
        r_locked = 0;
      end else begin
        r_locked = !r_interleave;
        r_locked_index = r_current;
      end
      r_current = -1;
    end

    if (q.aw_valid && s.aw_ready) begin
      hyd_mem_aw_t aw;
      check_ax("AW", q.aw);
      aw.id   = q.aw.id;
      aw.line = q.aw.addr[AddrWidth-1:LineOffsetWidth];
      aws.push_back(aw);
      aw_count++;
      writes_outstanding++;
      if (writes_outstanding > max_writes_outstanding) begin
        tb_error($sformatf("memory port %0d: %0d writes outstanding", port, writes_outstanding));
      end
      if (!dram.writes_pending.exists(aw.line)) dram.writes_pending[aw.line] = 0;
      dram.writes_pending[aw.line]++;
    end

    if (q.w_valid && s.w_ready) begin
      hyd_mem_wbeat_t wb;
      wb.data = q.w.data;
      wb.strb = q.w.strb;
      wb.user = q.w.user;
      wb.last = q.w.last;
      wbeats.push_back(wb);
      w_beats++;
    end
    if (q.w_valid) busy_w_cycles++;

    if (s.b_valid && q.b_ready) begin
      if (s.b.resp[1]) begin
        b_errors++;
        last_error_cycle = tb_cycle;
      end
      dram.writes_pending[bs[b_current].line]--;
      bs.delete(b_current);
      b_current = -1;
      b_count++;
      writes_outstanding--;
    end
    check_ready(q);

    complete_writes();
  endfunction

  // High after reset, low only shortly after error responses
  function void check_ready(hyd_mem_axi_req_t q);
    bit after_errors;
    if (!check_ready_high) return;
    if (!q.r_ready) r_ready_low++;
    if (!q.b_ready) b_ready_low++;
    after_errors = last_error_cycle >= 0 && tb_cycle - last_error_cycle <= ready_drop_window;
    if ((!q.r_ready || !q.b_ready) && !after_errors) begin
      tb_error($sformatf(
               "memory port %0d: RREADY %0d BREADY %0d after reset, %s",
               port,
               q.r_ready,
               q.b_ready,
               last_error_cycle < 0 ? "with no error response taken" : $sformatf(
                   "%0d cycles after the last error response", tb_cycle - last_error_cycle)
               ));
    end
  endfunction

  // Apply a write once its address and both data beats are in
  function void complete_writes();
    while (aws.size() > 0 && wbeats.size() >= 2) begin
      hyd_mem_aw_t aw;
      line_data_t d;
      bit [LineMaskWidth-1:0] mask;
      bit [WordsPerLine-1:0] poison;
      hyd_mem_b_t b;
      aw = aws.pop_front();
      for (int beat = 0; beat < 2; beat++) begin
        hyd_mem_wbeat_t wb;
        wb = wbeats.pop_front();
        if (wb.last != (beat == 1)) begin
          tb_error(
              $sformatf(
              "memory port %0d WLAST wrong on beat %0d of line %010h", port, beat, {aw.line, 6'b0}
              ));
        end
        d[beat*DataWidth+:DataWidth] = wb.data;
        mask[beat*StrbWidth+:StrbWidth] = wb.strb;
        poison[beat*WordsPerBeat+:WordsPerBeat] = wb.user;
      end
      if (!(&mask)) begin
        partial_writes++;
        if (!(dram.partial_strobe_ok.exists(aw.line) && dram.partial_strobe_ok[aw.line]))
          unexpected_partial++;
        // The first one is an error, later ones are only counted so other checks still run
        if (unexpected_partial == 1 && !(dram.partial_strobe_ok.exists(
                aw.line
            ) && dram.partial_strobe_ok[aw.line])) begin
          tb_error($sformatf(
                   "memory port %0d partial-strobe write of line %010h without a fill error (strobes %016h)",
                   port,
                   {
                     aw.line, 6'b0
                   },
                   mask
                   ));
        end
      end
      if (dram.write_err.exists(aw.line)) b.resp = dram.write_err[aw.line];
      else b.resp = RespOkay;
      if (b.resp == RespOkay) dram.write_line(aw.line, d, mask, poison, '1);
      b.id = aw.id;
      b.line = aw.line;
      b.ready_cycle = tb_cycle + draw_write_latency();
      bs.push_back(b);
    end
  endfunction

  // Pick a ready read response; same ID stays in order
  function int pick_read();
    int candidates[$];
    if (r_locked) return r_locked_index;
    foreach (reads[i]) begin
      bit older_same_id;
      if (reads[i].ready_cycle > tb_cycle) continue;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (reads[j].id == reads[i].id) older_same_id = 1;
      if (older_same_id) continue;
      candidates.push_back(i);
      if (!r_reorder) break;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  function int pick_b();
    int candidates[$];
    foreach (bs[i]) begin
      bit older_same_id;
      if (bs[i].ready_cycle > tb_cycle) continue;
      older_same_id = 0;
      for (int j = 0; j < i; j++) if (bs[j].id == bs[i].id) older_same_id = 1;
      if (older_same_id) continue;
      candidates.push_back(i);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1, 0)];
  endfunction

  // Outputs for the coming cycle; a valid stays up until its handshake
  function void drive();
    hyd_mem_axi_rsp_t s;
    s = vif.rsp;
    s.ar_ready = chance(ar_ready_percent);
    s.aw_ready = chance(aw_ready_percent);
    s.w_ready = !w_hold && chance(w_ready_percent);

    if (r_current < 0 && (r_locked || chance(r_valid_percent))) r_current = pick_read();
    if (r_current >= 0) begin
      hyd_mem_read_t rd;
      rd = reads[r_current];
      s.r_valid = 1'b1;
      s.r.id = rd.id;
      s.r.data = rd.data[rd.beat*DataWidth+:DataWidth];
      s.r.user = rd.poison[rd.beat*WordsPerBeat+:WordsPerBeat];
      s.r.resp = rd.resp;
      s.r.last = (rd.beat == 1);
    end else begin
      s.r_valid = 1'b0;
      s.r = '0;
    end

    if (b_current < 0 && chance(b_valid_percent)) b_current = pick_b();
    if (b_current >= 0) begin
      s.b_valid = 1'b1;
      s.b.id = bs[b_current].id;
      s.b.resp = bs[b_current].resp;
    end else begin
      s.b_valid = 1'b0;
      s.b = '0;
    end
    vif.rsp <= s;
  endfunction

  function void drive_reset();
    vif.rsp <= '0;
  endfunction

  function bit idle();
    return reads.size() == 0 && aws.size() == 0 && wbeats.size() == 0 && bs.size() == 0;
  endfunction
endclass
