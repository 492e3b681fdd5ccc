// Classes of the slice unit testbench: flat model, memory model, port driver
package hyd_slice_tb_pkg;

  import hyd_pkg::*;

  typedef logic [LineAddrWidth-1:0] line_t;
  typedef logic [LineDataWidth-1:0] data_t;
  typedef logic [LineMaskWidth-1:0] mask_t;
  typedef logic [WordsPerLine-1:0] poison_t;

  // Memory contents before any write: a fixed function of the real address
  function automatic data_t initial_data(line_t real_line);
    data_t data;
    for (int word = 0; word < LineDataWidth / 32; word++) begin
      logic [31:0] value;
      value = real_line[31:0] * 32'h9e37_79b9 + 32'(word) * 32'h85eb_ca6b + real_line[33:32];
      value = value ^ (value >> 13);
      data[word*32+:32] = value;
    end
    return data;
  endfunction

  // One write as the flat model sees it
  class write_rec;
    int port;
    mask_t mask;
    data_t data;
    longint send_cycle;
    longint ack_cycle;
  endclass

  // Flat memory. Every byte has one writing port in the random test, so the
  // writes of a byte are ordered by their send order, and a read may return any
  // write between the last one it must see and the last one sent before it ended.
  class flat_model;
    hyd_bankmap_t bankmap;
    write_rec writes[line_t][$];
    int errors;

    function new();
      bankmap = '0;
      errors  = 0;
    endfunction

    function void add_write(line_t line, write_rec rec);
      writes[line].push_back(rec);
    endfunction

    function data_t final_data(line_t line);
      data_t data;
      data = initial_data(line_unhash(line, bankmap));
      if (writes.exists(line)) begin
        write_rec list[$];
        list = writes[line];
        foreach (list[k]) begin
          for (int b = 0; b < LineBytes; b++) begin
            if (list[k].mask[b]) data[b*8+:8] = list[k].data[b*8+:8];
          end
        end
      end
      return data;
    endfunction

    function bit check_read(line_t line, int port, longint send_cycle, longint done_cycle,
                            data_t got, output string msg);
      data_t init;
      init = initial_data(line_unhash(line, bankmap));
      msg  = "";
      for (int b = 0; b < LineBytes; b++) begin
        logic [7:0] values[$];
        int lower;
        int upper;
        bit ok;
        values.push_back(init[b*8+:8]);
        lower = 0;
        upper = 0;
        if (writes.exists(line)) begin
          write_rec list[$];
          list = writes[line];
          foreach (list[k]) begin
            write_rec rec = list[k];
            if (rec.mask[b]) begin
              values.push_back(rec.data[b*8+:8]);
              if ((rec.ack_cycle <= send_cycle) ||
                  ((rec.port == port) && (rec.send_cycle < send_cycle))) begin
                lower = values.size() - 1;
              end
              if (rec.send_cycle < done_cycle) begin
                upper = values.size() - 1;
              end
            end
          end
        end
        ok = 0;
        for (int k = lower; k <= upper; k++) begin
          if (values[k] == got[b*8+:8]) ok = 1;
        end
        if (!ok) begin
          msg = $sformatf(
              "line %h byte %0d got %h, allowed write %0d..%0d (first %h, last %h)",
              line,
              b,
              got[b*8+:8],
              lower,
              upper,
              values[lower],
              values[upper]
          );
          return 0;
        end
      end
      return 1;
    endfunction
  endclass

  // Memory side: fill reads with random latency, interleaved beats in any
  // order, write-backs applied at their B, which returns in order
  class mem_agent;
    virtual hyd_slice_tb_if vif;
    data_t mem_data[line_t];
    poison_t mem_poison[line_t];
    int err_fills[line_t];
    int min_latency;
    int max_latency;
    int ar_ready_pct;
    int wb_ready_pct;
    bit wb_hold;
    int fills;
    int write_backs;
    int partial_write_backs;
    int errors;

    typedef struct {
      line_t line;
      int mshr;
      longint ready;
    } ar_t;

    typedef struct {
      int mshr;
      int beat;
      logic err;
      logic [WordsPerBeat-1:0] poison;
      logic [DataWidth-1:0] data;
      longint ready;
    } beat_t;

    typedef struct {
      line_t   line;
      mask_t   mask;
      poison_t poison;
      data_t   data;
      longint  done;
    } write_t;

    ar_t ar_q[$];
    beat_t beat_q[$];
    write_t write_q[$];
    bit mshr_busy[int];

    function new(virtual hyd_slice_tb_if vif);
      this.vif = vif;
      min_latency = 4;
      max_latency = 40;
      ar_ready_pct = 80;
      wb_ready_pct = 80;
      wb_hold = 0;
      fills = 0;
      write_backs = 0;
      partial_write_backs = 0;
      errors = 0;
    endfunction

    function data_t read_data(line_t real_line);
      if (mem_data.exists(real_line)) return mem_data[real_line];
      return initial_data(real_line);
    endfunction

    function poison_t read_poison(line_t real_line);
      if (mem_poison.exists(real_line)) return mem_poison[real_line];
      return '0;
    endfunction

    function bit write_pending(line_t real_line);
      foreach (write_q[k]) if (write_q[k].line == real_line) return 1;
      return 0;
    endfunction

    function bit busy();
      return (ar_q.size() != 0) || (beat_q.size() != 0) || (write_q.size() != 0) ||
          vif.fill_req_valid || vif.wb_valid;
    endfunction

    function int latency();
      return $urandom_range(max_latency, min_latency);
    endfunction

    task step(longint cycle);
      // Fill requests
      vif.fill_req_ready = ($urandom_range(99) < ar_ready_pct);
      if (vif.fill_req_valid && vif.fill_req_ready) begin
        ar_t ar;
        ar.line  = vif.fill_req.line;
        ar.mshr  = int'(vif.fill_req.mshr);
        ar.ready = cycle + latency();
        if (mshr_busy.exists(ar.mshr)) begin
          $error("memory: fill request reuses MSHR %0d with beats outstanding", ar.mshr);
          errors++;
        end
        mshr_busy[ar.mshr] = 1;
        ar_q.push_back(ar);
        fills++;
      end

      // A read waits behind a write of its line, as the memory port's tracker does
      for (int k = 0; k < ar_q.size(); k++) begin
        if ((ar_q[k].ready <= cycle) && !write_pending(ar_q[k].line)) begin
          data_t data;
          poison_t poison;
          int first;
          bit err;
          data = read_data(ar_q[k].line);
          poison = read_poison(ar_q[k].line);
          err = 0;
          if (err_fills.exists(ar_q[k].line) && (err_fills[ar_q[k].line] > 0)) begin
            err = 1;
            err_fills[ar_q[k].line]--;
            data = {16{32'hdead_beef}};
          end
          first = $urandom_range(1);
          for (int n = 0; n < BeatsPerLine; n++) begin
            beat_t beat;
            beat.mshr = ar_q[k].mshr;
            beat.beat = (n == 0) ? first : 1 - first;
            beat.err = err;
            beat.poison = poison[beat.beat*WordsPerBeat+:WordsPerBeat];
            beat.data = data[beat.beat*DataWidth+:DataWidth];
            beat.ready = cycle + n + $urandom_range(3);
            beat_q.push_back(beat);
          end
          ar_q.delete(k);
          k--;
        end
      end

      // One fill beat per cycle, any ready one
      vif.fill_beat_valid = 1'b0;
      vif.fill_beat = '0;
      begin
        int ready_idx[$];
        foreach (beat_q[k]) if (beat_q[k].ready <= cycle) ready_idx.push_back(k);
        if (ready_idx.size() != 0) begin
          int pick;
          beat_t beat;
          pick = ready_idx[$urandom_range(ready_idx.size()-1)];
          beat = beat_q[pick];
          vif.fill_beat_valid = 1'b1;
          vif.fill_beat.mshr = MshrIdxWidth'(beat.mshr);
          vif.fill_beat.beat = beat.beat[0];
          vif.fill_beat.err = beat.err;
          vif.fill_beat.poison = beat.poison;
          vif.fill_beat.data = beat.data;
          beat_q.delete(pick);
          begin
            bit other;
            other = 0;
            foreach (beat_q[k]) if (beat_q[k].mshr == beat.mshr) other = 1;
            if (!other) mshr_busy.delete(beat.mshr);
          end
        end
      end

      // Write-backs
      vif.wb_ready = !wb_hold && ($urandom_range(99) < wb_ready_pct);
      if (vif.wb_valid && vif.wb_ready) begin
        write_t wr;
        wr.line   = vif.wb.line;
        wr.mask   = vif.wb.mask;
        wr.poison = vif.wb.poison;
        wr.data   = vif.wb.data;
        wr.done   = cycle + latency();
        if (write_q.size() != 0 && write_q[$].done > wr.done) wr.done = write_q[$].done;
        write_q.push_back(wr);
        write_backs++;
        if (wr.mask != '1) partial_write_backs++;
      end
      vif.wb_done_valid = 1'b0;
      vif.wb_done = '0;
      if ((write_q.size() != 0) && (write_q[0].done <= cycle)) begin
        write_t  wr;
        data_t   data;
        poison_t poison;
        wr = write_q.pop_front();
        data = read_data(wr.line);
        poison = read_poison(wr.line);
        for (int b = 0; b < LineBytes; b++) begin
          if (wr.mask[b]) data[b*8+:8] = wr.data[b*8+:8];
        end
        for (int w = 0; w < WordsPerLine; w++) begin
          if (wr.mask[w*8+:8] != '0) poison[w] = wr.poison[w];
        end
        mem_data[wr.line]   = data;
        mem_poison[wr.line] = poison;
        vif.wb_done_valid   = 1'b1;
      end
    endtask
  endclass

  // One line request waiting to be sent
  class line_op;
    bit write;
    line_t line;
    mask_t mask;
    data_t data;
    bit crit_beat;
    int expect_err;  // -1 any, 0 none, 1 error
    bit check_data;
    longint send_cycle;
    longint done_cycle;
    data_t got;
    bit got_err;
    bit done;
    int tag_value;
    write_rec rec_ack;
    int part;
    bit stash;
    bit window;
    int event_id;

    function new();
      expect_err = 0;
      check_data = 1;
      done = 0;
      part = 0;
      stash = 0;
      window = 0;
      event_id = 0;
    endfunction
  endclass

  // Requester port: sends line requests with credits, collects read lines and acks
  class port_agent;
    int port;
    virtual hyd_slice_tb_if vif;
    flat_model model;
    int depth;
    int credits[BanksPerSlice][NumReqKinds];
    line_op pending[$];
    line_op outstanding[int];
    int send_pct;
    int ready_pct;
    int slice_bits;
    int max_reads;
    int reads_out;
    int errors;
    int reads_done;
    int writes_done;
    longint line_cycle;
    bit offered;
    hyd_rd_line_t offered_line;
    longint last_progress;

    function new(int port, virtual hyd_slice_tb_if vif, flat_model model, int depth,
                 int slice_bits);
      this.port = port;
      this.vif = vif;
      this.model = model;
      this.depth = depth;
      this.slice_bits = slice_bits;
      for (int b = 0; b < BanksPerSlice; b++) begin
        for (int k = 0; k < NumReqKinds; k++) credits[b][k] = depth;
      end
      send_pct = 60;
      ready_pct = 80;
      max_reads = 64;
      reads_out = 0;
      errors = 0;
      reads_done = 0;
      writes_done = 0;
      offered = 0;
      last_progress = 0;
    endfunction

    function bit busy();
      return (pending.size() != 0) || (outstanding.size() != 0);
    endfunction

    function void fail(string msg);
      $error("port %0d: %s", port, msg);
      errors++;
    endfunction

    function void finish_read(line_op op, longint cycle);
      string msg;
      op.done = 1;
      op.done_cycle = op.send_cycle;
      reads_done++;
      if ((op.expect_err >= 0) && (op.got_err != op.expect_err[0])) begin
        fail($sformatf("read of line %h: err %0d, expected %0d", op.line, op.got_err, op.expect_err
             ));
      end
      if (op.check_data && !op.got_err && !model.check_read(
              op.line, port, op.send_cycle, line_cycle, op.got, msg
          )) begin
        fail($sformatf("read data (sent %0d, done %0d): %s", op.send_cycle, line_cycle, msg));
      end
      op.done_cycle = line_cycle;
    endfunction

    task step(longint cycle);
      // Write acknowledges
      if (vif.ack_valid[port]) begin
        int tag;
        tag = int'(vif.ack[port].tag);
        if (!outstanding.exists(tag) || !outstanding[tag].write) begin
          fail($sformatf("acknowledge for tag %0d not an outstanding write", tag));
        end else begin
          line_op op;
          op = outstanding[tag];
          op.got_err = vif.ack[port].err;
          op.done = 1;
          op.done_cycle = cycle;
          if (op.rec_ack != null) op.rec_ack.ack_cycle = cycle;
          if ((op.expect_err >= 0) && (op.got_err != op.expect_err[0])) begin
            fail($sformatf(
                 "write ack of line %h: err %0d, expected %0d", op.line, op.got_err, op.expect_err
                 ));
          end
          outstanding.delete(tag);
          writes_done++;
          last_progress = cycle;
        end
      end

      // Read lines, both beats at once. A line not taken stays offered unchanged.
      if (offered && (!vif.rd_valid[port] || (vif.rd_line[port] !== offered_line))) begin
        fail("read line withdrawn or changed before it was taken");
      end
      vif.rd_ready[port] = ($urandom_range(99) < ready_pct);
      offered = vif.rd_valid[port] && !vif.rd_ready[port];
      offered_line = vif.rd_line[port];
      if (vif.rd_valid[port] && vif.rd_ready[port]) begin
        hyd_rd_line_t rd_line;
        int tag;
        rd_line = vif.rd_line[port];
        tag = int'(rd_line.tag);
        if (!outstanding.exists(tag) || outstanding[tag].write) begin
          fail($sformatf("read line for tag %0d not an outstanding read", tag));
        end else begin
          line_op op;
          op = outstanding[tag];
          if (rd_line.err != {BeatsPerLine{rd_line.err[0]}})
            fail("beats of one line differ in err");
          op.got = rd_line.data;
          op.got_err = rd_line.err[0];
          line_cycle = cycle;
          outstanding.delete(tag);
          reads_out--;
          finish_read(op, cycle);
          last_progress = cycle;
        end
      end

      // Send the next request when its bank has a credit and a tag is free. Reads
      // stop at the reorder buffer's size, as at a real port.
      vif.req_valid[port] = 1'b0;
      if ((pending.size() != 0) && ($urandom_range(99) < send_pct)) begin
        line_op op;
        int bank;
        int tag;
        op   = pending[0];
        bank = int'(op.line[slice_bits]);
        tag  = -1;
        for (int t = 0; t < 64; t++) begin
          if (!outstanding.exists(t) && (tag < 0)) tag = t;
        end
        if ((credits[bank][op.write] > 0) && (tag >= 0) && (op.write || (reads_out < max_reads)))
        begin
          hyd_line_req_t req;
          void'(pending.pop_front());
          credits[bank][op.write]--;
          req = '0;
          req.write = op.write;
          req.line = op.line;
          req.port = PortIdWidth'(port);
          req.tag = RobIdxWidth'(tag);
          req.age = AgeWidth'(cycle);
          if (!op.write) reads_out++;
          req.crit_beat = op.crit_beat;
          req.part = PartIdWidth'(op.part);
          req.stash = op.stash || op.window;
          req.window_hit = op.window;
          req.event_id = EventIdWidth'(op.event_id);
          req.event_en = op.window && op.write;
          req.mask = op.write ? op.mask : '0;
          req.data = op.write ? op.data : '0;
          vif.req[port] = req;
          vif.req_valid[port] = 1'b1;
          op.send_cycle = cycle;
          op.tag_value = tag;
          outstanding[tag] = op;
          if (op.write) begin
            write_rec rec = new();
            rec.port = port;
            rec.mask = op.mask;
            rec.data = op.data;
            rec.send_cycle = cycle;
            rec.ack_cycle = 64'h7fff_ffff_ffff_ffff;
            op.rec_ack = rec;
            model.add_write(op.line, rec);
          end
        end
      end

      // Credits count from the next cycle, as behind the crossbar register
      for (int b = 0; b < BanksPerSlice; b++) begin
        for (int k = 0; k < NumReqKinds; k++) begin
          if (vif.credit[port][b][k]) credits[b][k]++;
          if (credits[b][k] > depth) fail("credit above the buffer depth");
        end
      end
    endtask
  endclass

endpackage
