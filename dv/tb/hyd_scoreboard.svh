// Compares every R beat and B with the reference model

class hyd_scoreboard;
  hyd_ref_model model;
  longint reads_checked;
  longint writes_checked;
  longint beats_checked;
  longint bytes_checked;
  longint ambiguous_bytes;
  int unsigned mismatches;

  function new(hyd_ref_model m);
    model = m;
  endfunction

  function void check_resp(hyd_axi_txn t, string what, bit [1:0] resp, output bit skip_data);
    skip_data = 0;
    if (t.expect_slverr) begin
      if (resp != RespSlverr) begin
        tb_error($sformatf("%s resp %0d, SLVERR expected: %s", what, resp, t.describe()));
      end
      skip_data = 1;
    end else if (t.allow_slverr && resp == RespSlverr) begin
      skip_data = 1;
    end else if (resp != RespOkay) begin
      tb_error($sformatf("%s resp %0d, OKAY expected: %s", what, resp, t.describe()));
      skip_data = 1;
    end
  endfunction

  function void read_beat(hyd_axi_txn t, int unsigned index, beat_t data, bit [1:0] resp,
                          longint valid_cycle);
    int unsigned lo;
    int unsigned hi;
    addr_t a;
    line_t line;
    int unsigned line_off;
    line_data_t settled;
    bit is_settled;
    bit skip;
    byte unsigned values[$];
    beats_checked++;
    t.rresp_seen.push_back(resp);
    t.rdata_seen.push_back(data);
    check_resp(t, $sformatf("R beat %0d", index), resp, skip);
    if (skip || t.skip_data_check) return;
    t.beat_lanes(index, lo, hi);
    a = t.beat_addr(index);
    line = a[AddrWidth-1:LineOffsetWidth];
    line_off = (a[5:0] / BeatBytes) * BeatBytes;
    is_settled = model.settled_line(line, settled);
    for (int unsigned b = lo; b <= hi; b++) begin
      byte unsigned seen;
      bit ok;
      seen = data[b*8+:8];
      bytes_checked++;
      if (is_settled) begin
        ok = (seen == settled[(line_off+b)*8+:8]);
        if (!ok) values = '{settled[(line_off+b)*8+:8]};
      end else begin
        model.byte_candidates(line, line_off + b, t.t_ax, valid_cycle, values);
        ok = 0;
        foreach (values[v]) if (values[v] == seen) ok = 1;
        if (values.size() > 1) ambiguous_bytes++;
      end
      if (!ok) begin
        string exp;
        mismatches++;
        exp = "";
        foreach (values[v]) exp = {exp, $sformatf(" %02h", values[v])};
        tb_error($sformatf(
                 "read data byte %010h: seen %02h, model allows%s (beat %0d of %s)",
                 {line, 6'b0} + line_off + b,
                 seen,
                 exp,
                 index,
                 t.describe()
                 ));
      end
    end
  endfunction

  // A one-line read that a write's piece may or may not have reached. The piece is performed
  // at its slice in one step, so the read returns the model's line with all of it or with none
  // of it, and a mix of the two fails even where every byte alone is legal.
  function void check_whole_piece(hyd_axi_txn t);
    hyd_wr_event ev;
    line_t line;
    line_data_t without_piece;
    line_data_t with_piece;
    line_data_t seen;
    bit may_without;
    bit may_with;
    int unsigned from_with;
    int unsigned from_without;
    t.piece_seen = -1;
    if (t.burst != BurstIncr || t.size != 5 || t.len != 1 || t.addr[5:0] != 0) begin
      tb_error($sformatf("whole-piece check needs a one-line full-width read: %s", t.describe()));
      return;
    end
    foreach (t.rresp_seen[i]) begin
      if (t.rresp_seen[i] != RespOkay) begin
        tb_error($sformatf("whole-piece check has no data, the read answered %0d: %s",
                           t.rresp_seen[i], t.describe()));
        return;
      end
    end

    // The write's one piece of this line
    line = t.first_line();
    ev = null;
    foreach (t.whole_piece_of.events[i]) begin
      if (t.whole_piece_of.events[i].line != line) continue;
      if (ev != null) begin
        tb_error($sformatf("whole-piece check: %s has more than one piece of line %010h",
                           t.whole_piece_of.describe(), {line, 6'b0}));
        return;
      end
      ev = t.whole_piece_of.events[i];
    end
    if (ev == null) begin
      tb_error($sformatf("whole-piece check: %s has no piece of line %010h registered",
                         t.whole_piece_of.describe(), {line, 6'b0}));
      return;
    end
    if (!model.piece_versions(ev, t.t_ax, t.t_first_r, without_piece, with_piece)) begin
      tb_error($sformatf(
               "whole-piece check: other writes in flight leave line %010h open to more than two values for %s",
               {line, 6'b0},
               t.describe()
               ));
      return;
    end

    // Without the piece only if its B came after the AR, with it only if it could reach the slice
    may_without = !hyd_ref_model::before_read(ev, t.t_ax);
    may_with = ev.s < t.t_first_r;
    seen = {t.rdata_seen[1], t.rdata_seen[0]};
    if (may_with && seen == with_piece) t.piece_seen = 1;
    else if (may_without && seen == without_piece) t.piece_seen = 0;
    if (t.piece_seen >= 0) return;

    mismatches++;
    from_with = 0;
    from_without = 0;
    for (int b = 0; b < LineBytes; b++) begin
      if (seen[b*8+:8] == with_piece[b*8+:8]) from_with++;
      if (seen[b*8+:8] == without_piece[b*8+:8]) from_without++;
    end
    if (seen == without_piece) begin
      tb_error($sformatf("read returned line %010h without the piece of %s, whose B came first: %s",
                         {line, 6'b0}, t.whole_piece_of.describe(), t.describe()));
    end else if (seen == with_piece) begin
      tb_error($sformatf(
               "read returned line %010h with the piece of %s before the piece could reach its slice: %s",
               {line, 6'b0},
               t.whole_piece_of.describe(),
               t.describe()
               ));
    end else begin
      tb_error($sformatf(
               "read returned line %010h as neither the line without the piece of %s nor the line with it (%0d bytes match the first, %0d the second): %s",
               {line, 6'b0},
               t.whole_piece_of.describe(),
               from_without,
               from_with,
               t.describe()
               ));
    end
  endfunction

  function void read_done(hyd_axi_txn t);
    reads_checked++;
    if (t.whole_piece_of != null && !t.skip_data_check) check_whole_piece(t);
    model.read_end(t);
  endfunction

  function void write_done(hyd_axi_txn t);
    bit skip;
    writes_checked++;
    check_resp(t, "B", t.bresp, skip);
    model.write_end(t, t.t_b);
  endfunction
endclass
