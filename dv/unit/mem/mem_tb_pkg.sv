// Classes of the memory port testbench: flat reference, AXI slave memory, slice drivers
package mem_tb_pkg;

  import hyd_pkg::*;

  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [LineDataWidth-1:0] line_data_t;
  typedef logic [LineMaskWidth-1:0] line_mask_t;
  typedef logic [WordsPerLine-1:0] poison_t;

  localparam int unsigned NumMshrs = 1 << MshrIdxWidth;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // Content of a line that was never written
  function automatic line_data_t initial_data(line_t line);
    line_data_t data;
    for (int unsigned word = 0; word < LineDataWidth / 32; word++) begin
      data[word*32+:32] = 32'(line) * 32'h9e37_79b1 + 32'(word) * 32'h85eb_ca6b;
    end
    return data;
  endfunction

  // Flat memory of whole lines with a poison bit per 64-bit word
  class flat_memory;
    line_data_t data[line_t];
    poison_t poison[line_t];

    function void read(line_t line, output line_data_t value, output poison_t marks);
      if (data.exists(line)) begin
        value = data[line];
        marks = poison[line];
      end else begin
        value = initial_data(line);
        marks = '0;
      end
    endfunction

    function void write(line_t line, line_data_t value, line_mask_t mask, poison_t marks);
      line_data_t current;
      poison_t current_marks;
      read(line, current, current_marks);
      for (int unsigned byte_index = 0; byte_index < LineMaskWidth; byte_index++) begin
        if (mask[byte_index]) begin
          current[byte_index*8+:8] = value[byte_index*8+:8];
        end
      end
      for (int unsigned word = 0; word < WordsPerLine; word++) begin
        if (|mask[word*8+:8]) begin
          current_marks[word] = marks[word];
        end
      end
      data[line]   = current;
      poison[line] = current_marks;
    endfunction
  endclass

  // What the slices handed over, and what must come back
  class scoreboard;
    int unsigned first_slice;
    int unsigned num_clients;
    int errors;
    flat_memory reference;

    typedef struct {
      line_t      line;
      line_data_t data;
      poison_t    poison;
      int         accept_cycle;
      int         request_cycle;
      int         beats;
      bit         issued;
      int         compare_cycle;
      bit         either_data;
      bit         held;
      int         order;
    } fill_t;

    typedef struct {
      int         client;
      line_t      line;
      line_data_t data;
      line_mask_t mask;
      poison_t    poison;
      int         accept_cycle;
    } write_t;

    typedef struct {
      bit         beat;
      logic [1:0] resp;
    } beat_expect_t;

    typedef struct {
      hyd_err_kind_e kind;
      line_t         line;
    } err_expect_t;

    fill_t fills[int];
    write_t aw_expect[$];
    write_t w_expect[$];
    write_t in_flight[$];
    int w_beat;
    beat_expect_t beat_expect[int][$];
    logic [1:0] b_expect[int][$];
    err_expect_t err_expect[$];

    int fills_done;
    int writes_done;
    int either_data_fills;
    int fill_errors;
    int write_errors;

    // Fills that owe nothing to a write must reach AR within this bound while
    // check_fill_latency is set (ARREADY always high)
    bit check_fill_latency;
    int fill_latency_bound = 16;
    int slow_free_fills;
    int max_free_latency;
    int held_fills;
    int overtakes;
    int fill_order;

    // A held fill must reach AR within this bound of its line's last B while
    // check_held_latency is set, the bound of a fill that never waited
    bit check_held_latency;
    int slow_held_fills;
    int max_held_latency;
    int last_b_cycle[line_t];

    function new(int unsigned first, int unsigned clients);
      first_slice = first;
      num_clients = clients;
      reference = new();
      errors = 0;
      w_beat = 0;
    endfunction

    function void fail(string message);
      errors++;
      if (errors <= 20) $display("ERROR: %s", message);
    endfunction

    function int key(int client, int mshr);
      return client * NumMshrs + mshr;
    endfunction

    function bit line_fetching(int client, line_t line);
      foreach (fills[k]) begin
        if (k / NumMshrs == client && fills[k].line == line) return 1;
      end
      return 0;
    endfunction

    // Slice side
    function void on_wb_accept(int client, hyd_wb_req_t wb, int cycle);
      write_t entry;
      entry = '{
          client: client,
          line: wb.line,
          data: wb.data,
          mask: wb.mask,
          poison: wb.poison,
          accept_cycle: cycle
      };
      reference.write(wb.line, wb.data, wb.mask, wb.poison);
      foreach (fills[k]) begin
        if (k / NumMshrs == client && fills[k].line == wb.line && !fills[k].issued) begin
          if (!fills[k].held) held_fills++;
          fills[k].held = 1;
        end
      end
      // A write taken after its line's fill passed the tracker compare may or
      // may not reach that fill, so the fill's data is not checked
      foreach (fills[k]) begin
        if (k / NumMshrs == client && fills[k].line == wb.line && fills[k].compare_cycle >= 0 &&
            fills[k].compare_cycle < cycle) begin
          fills[k].either_data = 1;
          either_data_fills++;
        end
      end
      aw_expect.push_back(entry);
      w_expect.push_back(entry);
      in_flight.push_back(entry);
    endfunction

    // The request cycle is when the slice first offered the fill
    function void on_fill_accept(int client, hyd_fill_req_t request, int cycle, int request_cycle);
      fill_t entry;
      int k;
      k = key(client, request.mshr);
      if (fills.exists(k))
        fail($sformatf("fill on busy MSHR %0d of client %0d", request.mshr, client));
      entry.line = request.line;
      reference.read(request.line, entry.data, entry.poison);
      entry.accept_cycle = cycle;
      entry.request_cycle = request_cycle;
      entry.beats = 0;
      entry.issued = 0;
      entry.compare_cycle = -1;
      entry.either_data = 0;
      entry.held = 0;
      entry.order = fill_order++;
      foreach (in_flight[i]) begin
        if (in_flight[i].client == client && in_flight[i].line == request.line) entry.held = 1;
      end
      if (entry.held) held_fills++;
      fills[k] = entry;
    endfunction

    // The fill leaves the queue through the tracker compare: every write taken
    // up to this cycle must be in the data it returns
    function void on_compare(int client, int mshr, int cycle);
      int k;
      k = key(client, mshr);
      if (!fills.exists(k)) begin
        fail($sformatf("compare of an unknown fill, client %0d MSHR %0d", client, mshr));
        return;
      end
      fills[k].compare_cycle = cycle;
      reference.read(fills[k].line, fills[k].data, fills[k].poison);
    endfunction

    // Memory side, called by the slave model at each handshake
    function void on_ar(hyd_mem_ax_t ar, int cycle);
      int client;
      int k;
      client = int'(ar.id[MemIdWidth-1:MshrIdxWidth]) - int'(first_slice);
      if (client < 0 || client >= int'(num_clients)) begin
        fail($sformatf("ARID %h names no client", ar.id));
        return;
      end
      k = key(client, int'(ar.id[MshrIdxWidth-1:0]));
      if (ar.len != 8'd1 || ar.size != 3'd5 || ar.burst != BurstIncr || ar.addr[5:0] != 0) begin
        fail($sformatf(
             "AR shape len %0d size %0d burst %0d addr %h", ar.len, ar.size, ar.burst, ar.addr));
      end
      if (!fills.exists(k) || fills[k].issued) begin
        fail($sformatf("AR id %h with no fill waiting", ar.id));
        return;
      end
      if (ar.addr[AddrWidth-1:LineOffsetWidth] != fills[k].line) begin
        fail($sformatf(
             "AR id %h line %h, fill line %h", ar.id, ar.addr[AddrWidth-1:6], fills[k].line));
      end
      foreach (in_flight[i]) begin
        if (in_flight[i].line == fills[k].line && in_flight[i].accept_cycle <= fills[k].compare_cycle)
        begin
          fail($sformatf(
               "cycle %0d: AR for line %h before the B of its write-back", cycle, fills[k].line));
        end
      end
      fills[k].issued = 1;

      if (fills[k].held && check_held_latency && last_b_cycle.exists(fills[k].line)) begin
        int latency;
        latency = cycle - ((last_b_cycle[fills[k].line] > fills[k].request_cycle) ?
            last_b_cycle[fills[k].line] : fills[k].request_cycle);
        if (latency > max_held_latency) max_held_latency = latency;
        if (latency > fill_latency_bound) begin
          slow_held_fills++;
          fail($sformatf(
               "cycle %0d: held fill of line %h reached AR %0d cycles after its B",
               cycle,
               fills[k].line,
               latency
               ));
        end
      end

      // A fill with no write of its line in flight must not wait behind one that has
      if (!fills[k].held) begin
        int latency;
        latency = cycle - fills[k].request_cycle;
        if (check_fill_latency) begin
          if (latency > max_free_latency) max_free_latency = latency;
          if (latency > fill_latency_bound) begin
            slow_free_fills++;
            fail($sformatf(
                 "cycle %0d: fill of line %h reached AR after %0d cycles",
                 cycle,
                 fills[k].line,
                 latency
                 ));
          end
        end
        foreach (fills[j]) begin
          if (fills[j].held && !fills[j].issued && fills[j].order < fills[k].order) begin
            overtakes++;
            break;
          end
        end
      end
    endfunction

    function void on_aw(hyd_mem_ax_t aw);
      write_t entry;
      if (aw_expect.size() == 0) begin
        fail("AW with no write-back");
        return;
      end
      entry = aw_expect.pop_front();
      if (aw.id != {3'(first_slice + entry.client), 5'd0}) begin
        fail($sformatf("AWID %h for client %0d", aw.id, entry.client));
      end
      if (aw.addr != {entry.line, 6'd0} || aw.len != 8'd1 || aw.size != 3'd5 ||
          aw.burst != BurstIncr) begin
        fail($sformatf(
             "AW addr %h len %0d size %0d, expected line %h", aw.addr, aw.len, aw.size, entry.line
             ));
      end
    endfunction

    function void on_w(hyd_mem_w_t w);
      write_t entry;
      if (w_expect.size() == 0) begin
        fail("W with no write-back");
        return;
      end
      entry = w_expect[0];
      if (w.data != entry.data[w_beat*DataWidth+:DataWidth]) fail("W data");
      if (w.strb != entry.mask[w_beat*32+:32]) fail($sformatf("WSTRB %h", w.strb));
      if (w.user != entry.poison[w_beat*WordsPerBeat+:WordsPerBeat]) fail("WUSER poison");
      if (w.last != (w_beat == 1)) fail("WLAST");
      if (w_beat == 1) begin
        void'(w_expect.pop_front());
        w_beat = 0;
      end else begin
        w_beat = 1;
      end
    endfunction

    function void on_b(int client, line_t line, logic [1:0] resp, int cycle);
      int found;
      found = -1;
      foreach (in_flight[i]) begin
        if (found < 0 && in_flight[i].client == client) found = i;
      end
      if (found < 0 || in_flight[found].line != line) begin
        fail($sformatf("B of client %0d line %h out of order", client, line));
      end else begin
        in_flight.delete(found);
      end
      last_b_cycle[line] = cycle;
      b_expect[client].push_back(resp);
      if (resp[1]) err_expect.push_back('{kind: ErrWriteResp, line: line});
    endfunction

    function void on_r(int client, int mshr, bit beat, logic [1:0] resp, bit burst_error,
                       line_t line);
      beat_expect[key(client, mshr)].push_back('{beat: beat, resp: resp});
      if (beat && burst_error) err_expect.push_back('{kind: ErrFillResp, line: line});
    endfunction

    // Outputs of the port toward the slices
    function void check_fill_beat(int client, hyd_fill_beat_t beat, output bit done);
      int k;
      beat_expect_t expected;
      done = 0;
      k = key(client, beat.mshr);
      if (!fills.exists(k) || !beat_expect.exists(k) || beat_expect[k].size() == 0) begin
        fail($sformatf("fill beat for idle MSHR %0d of client %0d", beat.mshr, client));
        return;
      end
      expected = beat_expect[k].pop_front();
      if (beat.beat != expected.beat || beat.beat != (fills[k].beats == 1)) begin
        fail($sformatf("fill beat index %0d", beat.beat));
      end
      if (beat.err != expected.resp[1]) fail("fill beat error flag");
      if (beat.err) fill_errors++;
      if (!expected.resp[1] && !fills[k].either_data) begin
        if (beat.data != fills[k].data[beat.beat*DataWidth+:DataWidth]) begin
          fail($sformatf("fill data of line %h beat %0d", fills[k].line, beat.beat));
        end
        if (beat.poison != fills[k].poison[beat.beat*WordsPerBeat+:WordsPerBeat]) begin
          fail($sformatf("fill poison of line %h", fills[k].line));
        end
      end
      fills[k].beats++;
      if (fills[k].beats == 2) begin
        fills.delete(k);
        fills_done++;
        done = 1;
      end
    endfunction

    function void check_wb_done(int client, hyd_wb_done_t result);
      logic [1:0] resp;
      if (!b_expect.exists(client) || b_expect[client].size() == 0) begin
        fail($sformatf("write done for client %0d with no B", client));
        return;
      end
      resp = b_expect[client].pop_front();
      if (result.err != resp[1] || result.decerr != (resp == RespDecerr)) begin
        fail($sformatf("write done flags %b%b for BRESP %0d", result.err, result.decerr, resp));
      end
      if (result.err) write_errors++;
      writes_done++;
    endfunction

    function void check_err(hyd_err_event_t event_info);
      int found;
      found = -1;
      foreach (err_expect[i]) begin
        if (found < 0 && err_expect[i].kind == event_info.kind && err_expect[i].line == event_info.line)
          found = i;
      end
      if (found < 0)
        fail($sformatf("unexpected error event kind %0d line %h", event_info.kind, event_info.line
             ));
      else err_expect.delete(found);
    endfunction

    function int held_waiting();
      int count;
      count = 0;
      foreach (fills[k]) if (fills[k].held && !fills[k].issued) count++;
      return count;
    endfunction

    function bit drained();
      return fills.size() == 0 && in_flight.size() == 0 && aw_expect.size() == 0 &&
          w_expect.size() == 0;
    endfunction
  endclass

  // AXI4 slave memory with random latency, backpressure and errors. Writes
  // become visible when their B is sent, reads see memory at AR, so a fill
  // sent ahead of a write's B reads stale data.
  class axi_slave;
    flat_memory memory;
    scoreboard board;

    int ar_ready_percent = 70;
    int aw_ready_percent = 70;
    int w_ready_percent = 70;
    int read_latency_min = 4;
    int read_latency_max = 40;
    int write_latency_min = 4;
    int write_latency_max = 60;
    int read_error_percent = 3;
    int write_error_percent = 3;

    typedef struct {
      logic [MemIdWidth-1:0] id;
      line_t                 line;
      line_data_t            data;
      poison_t               poison;
      int                    due;
      int                    beat;
      logic [1:0][1:0]       resp;
    } read_t;

    typedef struct {
      logic [MemIdWidth-1:0] id;
      line_t                 line;
    } aw_t;

    typedef struct {
      line_data_t data;
      line_mask_t strb;
      poison_t    user;
    } w_line_t;

    typedef struct {
      logic [MemIdWidth-1:0] id;
      line_t                 line;
      line_data_t            data;
      line_mask_t            strb;
      poison_t               user;
      int                    due;
      logic [1:0]            resp;
    } write_t;

    read_t reads[$];
    aw_t aws[$];
    w_line_t w_lines[$];
    w_line_t w_current;
    int w_beat;
    write_t writes[$];
    int r_pick = -1;
    int b_pick = -1;
    bit r_stalled;
    bit b_stalled;
    int r_stall_cycles;
    int b_stall_cycles;
    int last_b_due[int];

    function new(scoreboard sb);
      memory = new();
      board  = sb;
      w_beat = 0;
    endfunction

    function logic [1:0] error_resp(int percent);
      if (!chance(percent)) return RespOkay;
      return chance(50) ? RespSlverr : RespDecerr;
    endfunction

    function void drive(int cycle, output hyd_mem_axi_rsp_t rsp);
      int candidates[$];
      rsp = '0;
      rsp.ar_ready = chance(ar_ready_percent);
      rsp.aw_ready = chance(aw_ready_percent);
      rsp.w_ready = chance(w_ready_percent);

      // Any read that is due may send its next beat, so IDs interleave. A beat
      // that met RREADY low stays on the channel until it is taken.
      if (!r_stalled) begin
        r_pick = -1;
        foreach (reads[i]) if (reads[i].due <= cycle) candidates.push_back(i);
        if (candidates.size() > 0) r_pick = candidates[$urandom_range(0, candidates.size()-1)];
      end
      if (r_pick >= 0) begin
        rsp.r_valid = 1'b1;
        rsp.r.id = reads[r_pick].id;
        rsp.r.data = reads[r_pick].data[reads[r_pick].beat*DataWidth+:DataWidth];
        rsp.r.user = reads[r_pick].poison[reads[r_pick].beat*WordsPerBeat+:WordsPerBeat];
        rsp.r.resp = reads[r_pick].resp[reads[r_pick].beat];
        rsp.r.last = (reads[r_pick].beat == 1);
      end

      // The oldest write of each ID that is due
      candidates.delete();
      if (!b_stalled) begin
        b_pick = -1;
        foreach (writes[i]) begin
          bit older_same_id;
          older_same_id = 0;
          for (int j = 0; j < i; j++) if (writes[j].id == writes[i].id) older_same_id = 1;
          if (!older_same_id && writes[i].due <= cycle) candidates.push_back(i);
        end
        if (candidates.size() > 0) b_pick = candidates[$urandom_range(0, candidates.size()-1)];
      end
      if (b_pick >= 0) begin
        rsp.b_valid = 1'b1;
        rsp.b.id = writes[b_pick].id;
        rsp.b.resp = writes[b_pick].resp;
      end
    endfunction

    function void observe(int cycle, hyd_mem_axi_req_t req, hyd_mem_axi_rsp_t rsp);
      if (req.ar_valid && rsp.ar_ready) begin
        read_t entry;
        board.on_ar(req.ar, cycle);
        entry.id   = req.ar.id;
        entry.line = req.ar.addr[AddrWidth-1:LineOffsetWidth];
        memory.read(entry.line, entry.data, entry.poison);
        entry.due = cycle + $urandom_range(read_latency_min, read_latency_max);
        entry.beat = 0;
        entry.resp[0] = error_resp(read_error_percent);
        entry.resp[1] = chance(50) ? entry.resp[0] : RespOkay;
        reads.push_back(entry);
      end

      if (req.aw_valid && rsp.aw_ready) begin
        board.on_aw(req.aw);
        aws.push_back('{id: req.aw.id, line: req.aw.addr[AddrWidth-1:LineOffsetWidth]});
      end

      if (req.w_valid && rsp.w_ready) begin
        board.on_w(req.w);
        w_current.data[w_beat*DataWidth+:DataWidth] = req.w.data;
        w_current.strb[w_beat*32+:32] = req.w.strb;
        w_current.user[w_beat*WordsPerBeat+:WordsPerBeat] = req.w.user;
        if (req.w.last) begin
          w_lines.push_back(w_current);
          w_beat = 0;
        end else begin
          w_beat = 1;
        end
      end

      while (aws.size() > 0 && w_lines.size() > 0) begin
        aw_t address;
        w_line_t data;
        write_t entry;
        int due;
        address = aws.pop_front();
        data = w_lines.pop_front();
        due = cycle + $urandom_range(write_latency_min, write_latency_max);
        entry = '{
            id: address.id,
            line: address.line,
            data: data.data,
            strb: data.strb,
            user: data.user,
            due: due,
            resp: error_resp(write_error_percent)
        };
        writes.push_back(entry);
      end

      r_stalled = (r_pick >= 0) && !req.r_ready;
      b_stalled = (b_pick >= 0) && !req.b_ready;
      if (r_stalled) r_stall_cycles++;
      if (b_stalled) b_stall_cycles++;

      if (r_pick >= 0 && req.r_ready) begin
        int client;
        client = int'(reads[r_pick].id[MemIdWidth-1:MshrIdxWidth]) - int'(board.first_slice);
        board.on_r(client, int'(reads[r_pick].id[MshrIdxWidth-1:0]), reads[r_pick].beat == 1,
                   reads[r_pick].resp[reads[r_pick].beat],
                   reads[r_pick].resp[0][1] || reads[r_pick].resp[1][1], reads[r_pick].line);
        if (reads[r_pick].beat == 1) reads.delete(r_pick);
        else reads[r_pick].beat = 1;
      end

      if (b_pick >= 0 && req.b_ready) begin
        int client;
        client = int'(writes[b_pick].id[MemIdWidth-1:MshrIdxWidth]) - int'(board.first_slice);
        memory.write(writes[b_pick].line, writes[b_pick].data, writes[b_pick].strb,
                     writes[b_pick].user);
        board.on_b(client, writes[b_pick].line, writes[b_pick].resp, cycle);
        writes.delete(b_pick);
      end
    endfunction

    function bit idle();
      return reads.size() == 0 && writes.size() == 0 && aws.size() == 0 && w_lines.size() == 0;
    endfunction
  endclass

  // One slice: random fills and write-backs over a small pool of lines
  class slice_driver;
    int client;
    scoreboard board;
    line_t pool[$];
    bit busy_mshr[NumMshrs];

    int fill_percent = 30;
    int wb_percent = 30;
    int partial_percent = 20;
    int poison_percent = 5;
    int same_cycle_percent = 50;
    int fresh_percent = 0;
    bit enable_fill = 1;
    bit enable_wb = 1;

    bit fill_valid;
    hyd_fill_req_t fill;
    bit wb_valid;
    hyd_wb_req_t wb;
    int fills_sent;
    int wbs_sent;

    function new(int id, scoreboard sb, int pool_size);
      client = id;
      board  = sb;
      // The low line bits stand for the slice, so each client owns its lines
      for (int i = 0; i < pool_size; i++) begin
        pool.push_back(line_t'(($urandom_range(0, 1 << 20) << 1) | id));
      end
      fill_valid = 0;
      wb_valid   = 0;
    endfunction

    function int free_mshr();
      int candidates[$];
      for (int i = 0; i < NumMshrs; i++) if (!busy_mshr[i]) candidates.push_back(i);
      if (candidates.size() == 0) return -1;
      return candidates[$urandom_range(0, candidates.size()-1)];
    endfunction

    function bit start_fill(line_t line);
      int mshr;
      if (fill_valid || board.line_fetching(client, line)) return 0;
      mshr = free_mshr();
      if (mshr < 0) return 0;
      busy_mshr[mshr] = 1;
      fill.line = line;
      fill.mshr = MshrIdxWidth'(mshr);
      fill_valid = 1;
      return 1;
    endfunction

    function void drive();
      if (enable_fill && !fill_valid && chance(fill_percent)) begin
        line_t line;
        if (chance(fresh_percent)) line = line_t'(($urandom_range(0, 1 << 24) << 1) | client);
        else line = pool[$urandom_range(0, pool.size()-1)];
        // A slice never fetches a line that is still waiting in its write-back buffer
        if (!(wb_valid && wb.line == line)) void'(start_fill(line));
      end
      // Nor writes back a line while it fetches it
      if (enable_wb && !wb_valid && chance(wb_percent)) begin
        line_t candidates[$];
        foreach (pool[i]) begin
          if (!board.line_fetching(client, pool[i]) && !(fill_valid && fill.line == pool[i])) begin
            candidates.push_back(pool[i]);
          end
        end
        if (candidates.size() > 0) start_wb(candidates[$urandom_range(0, candidates.size()-1)]);
      end
    endfunction

    function void start_wb(line_t line);
      wb.line = line;
      for (int word = 0; word < LineDataWidth / 32; word++) wb.data[word*32+:32] = $urandom;
      if (chance(partial_percent)) begin
        wb.mask = {$urandom, $urandom};
        if (wb.mask == '0) wb.mask[0] = 1'b1;
      end else begin
        wb.mask = '1;
      end
      for (int word = 0; word < WordsPerLine; word++) wb.poison[word] = chance(poison_percent);
      wb_valid = 1;
    endfunction

    // A write-back of the line that passes the tracker compare in this cycle
    function void compare_cycle_wb(line_t line);
      if (enable_wb && !wb_valid && !(fill_valid && fill.line == line) && chance(
              same_cycle_percent
          ))
        start_wb(line);
    endfunction

    // The fill of a line whose write-back is handed over in this same cycle
    function void same_cycle_fill();
      if (enable_fill && chance(same_cycle_percent)) void'(start_fill(wb.line));
    endfunction

    function void fill_done(int mshr);
      busy_mshr[mshr] = 0;
    endfunction
  endclass

endpackage
