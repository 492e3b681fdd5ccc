// Transaction-level reference model: a flat memory of bytes with the writes in flight
//
// Every write is kept as one event per line piece with the cycle it could first reach its
// slice (s) and the cycle of its B handshake (e). A write whose B came before a read's AR is
// ordered before the read, and writes of one port to one line keep their AW order. A read may
// return a written byte when the write could be ordered before it (s earlier than the beat)
// and no later write is certainly ordered before the read. Writes certainly ordered before
// every open read fold into the line.

class hyd_wr_event;
  longint uid;
  int port;
  line_t line;
  longint aw_cycle;
  int order;
  longint s;
  longint e;
  bit [LineMaskWidth-1:0] mask;
  line_data_t data;

  function bit done();
    return e >= 0;
  endfunction
endclass

class hyd_line_rec;
  line_data_t  base;
  hyd_wr_event events[$];
endclass

class hyd_ref_model;
  hyd_dram dram;
  hyd_line_rec lines[line_t];
  line_data_t reset_image[line_t];
  longint open_reads[longint];
  bit open_lines[line_t];
  longint events_folded;
  longint events_live;

  function new(hyd_dram store);
    dram = store;
  endfunction

  // Cache contents are lost on reset, so the flat model restarts from memory
  function void reset();
    lines.delete();
    open_reads.delete();
    open_lines.delete();
    events_live = 0;
    reset_image = dram.data;
  endfunction

  // Memory as it was at the last reset; lines never written hold their initial pattern
  function line_data_t baseline(line_t line);
    if (reset_image.exists(line)) return reset_image[line];
    return dram.initial_line(line);
  endfunction

  function hyd_line_rec line_rec(line_t line);
    if (!lines.exists(line)) begin
      hyd_line_rec r;
      r = new();
      r.base = baseline(line);
      lines[line] = r;
    end
    return lines[line];
  endfunction

  // Oldest start of an open read; nothing older can still look at the past
  function longint horizon();
    longint t;
    t = tb_cycle;
    foreach (open_reads[uid]) if (open_reads[uid] < t) t = open_reads[uid];
    return t;
  endfunction

  static function bit ordered(hyd_wr_event a, hyd_wr_event b);
    if (a.uid == b.uid) return a.order < b.order;
    if (a.port == b.port) return a.aw_cycle < b.aw_cycle;
    return a.done() && a.e < b.s;
  endfunction

  // Certainly performed before a read whose AR handshake was in cycle rs
  static function bit before_read(hyd_wr_event a, longint rs);
    return a.done() && a.e < rs;
  endfunction

  // Split a write burst into line pieces; a piece ends where the line changes or a byte repeats
  function void write_begin(hyd_axi_txn t, longint s);
    hyd_wr_event ev;
    line_t cur_line;
    int order;
    ev = null;
    order = 0;
    for (int unsigned i = 0; i < t.beats(); i++) begin
      line_t l;
      addr_t a;
      int unsigned lo;
      int unsigned hi;
      int unsigned line_off;
      l = t.beat_line(i);
      a = t.beat_addr(i);
      t.beat_lanes(i, lo, hi);
      line_off = (a[5:0] / BeatBytes) * BeatBytes;
      if (ev != null && l == cur_line) begin
        for (int unsigned b = lo; b <= hi; b++) begin
          if (t.wstrb[i][b] && ev.mask[line_off+b]) begin
            add_event(cur_line, ev);
            ev = null;
            break;
          end
        end
      end else if (ev != null) begin
        add_event(cur_line, ev);
        ev = null;
      end
      if (ev == null) begin
        ev = new();
        ev.uid = t.uid;
        ev.port = t.port;
        ev.aw_cycle = t.t_ax;
        ev.order = order++;
        ev.s = s;
        ev.e = -1;
        ev.mask = '0;
        ev.data = '0;
        cur_line = l;
        t.events.push_back(ev);
      end
      for (int unsigned b = lo; b <= hi; b++) begin
        if (t.wstrb[i][b]) begin
          ev.mask[line_off+b] = 1'b1;
          ev.data[(line_off+b)*8+:8] = t.wdata[i][b*8+:8];
        end
      end
    end
    if (ev != null) add_event(cur_line, ev);
  endfunction

  function void add_event(line_t line, hyd_wr_event ev);
    hyd_line_rec r;
    if (ev.mask == '0) return;
    ev.line = line;
    r = line_rec(line);
    r.events.push_back(ev);
    open_lines[line] = 1;
    events_live++;
  endfunction

  function void write_end(hyd_axi_txn t, longint e);
    foreach (t.events[i]) t.events[i].e = e;
    prune_all_of(t);
  endfunction

  function void prune_all_of(hyd_axi_txn t);
    // Lines are found again through the addresses of the burst
    for (int unsigned i = 0; i < t.beats(); i++) begin
      line_t l;
      l = t.beat_line(i);
      if (lines.exists(l)) prune(l);
    end
  endfunction

  function void read_begin(hyd_axi_txn t);
    open_reads[t.uid] = t.t_ax;
  endfunction

  function void read_end(hyd_axi_txn t);
    if (open_reads.exists(t.uid)) open_reads.delete(t.uid);
  endfunction

  // Lines whose last prune left events behind are visited again now and then
  function void prune_open();
    line_t done_lines[$];
    foreach (open_lines[l]) begin
      prune(l);
      if (lines[l].events.size() == 0) done_lines.push_back(l);
    end
    foreach (done_lines[i]) open_lines.delete(done_lines[i]);
  endfunction

  // Drop superseded events and fold settled ones into the line
  function void prune(line_t line);
    hyd_line_rec r;
    longint h;
    r = lines[line];
    h = horizon();
    for (int i = r.events.size() - 1; i >= 0; i--) begin
      bit [LineMaskWidth-1:0] covered;
      covered = '0;
      foreach (r.events[j]) begin
        if (j != i && before_read(r.events[j], h) && ordered(r.events[i], r.events[j]))
          covered |= r.events[j].mask;
      end
      if ((r.events[i].mask & ~covered) == '0) begin
        r.events.delete(i);
        events_live--;
      end
    end
    while (r.events.size() > 0) begin
      hyd_wr_event head;
      bit ok;
      head = r.events[0];
      ok   = before_read(head, h);
      for (int j = 1; ok && j < r.events.size(); j++) begin
        if ((r.events[j].mask & head.mask) != '0 && !ordered(head, r.events[j])) ok = 0;
      end
      if (!ok) break;
      for (int b = 0; b < LineBytes; b++) if (head.mask[b]) r.base[b*8+:8] = head.data[b*8+:8];
      r.events.pop_front();
      events_live--;
      events_folded++;
    end
  endfunction

  // Values that a read started at rs, with its beat valid at rend, may see in one byte
  function void byte_candidates(line_t line, int unsigned offset, longint rs, longint rend,
                                ref byte unsigned values[$]);
    hyd_line_rec r;
    bit base_ok;
    values.delete();
    if (!lines.exists(line)) begin
      line_data_t d;
      d = baseline(line);
      values.push_back(d[offset*8+:8]);
      return;
    end
    r = lines[line];
    base_ok = 1;
    foreach (r.events[i]) begin
      bit superseded;
      if (!r.events[i].mask[offset]) continue;
      if (before_read(r.events[i], rs)) base_ok = 0;
      if (!(r.events[i].s < rend)) continue;
      superseded = 0;
      foreach (r.events[j]) begin
        if (j == i || !r.events[j].mask[offset]) continue;
        if (before_read(r.events[j], rs) && ordered(r.events[i], r.events[j])) begin
          superseded = 1;
          break;
        end
      end
      if (!superseded) values.push_back(r.events[i].data[offset*8+:8]);
    end
    if (base_ok) values.push_back(r.base[offset*8+:8]);
  endfunction

  // The line as a read started at rs sees it, once without the write piece ev and once with it.
  // Both take every piece certainly ordered before the read. Returns 0 when another piece in
  // flight could be seen as well, or when pieces before the read overlap in a free order, because
  // then two lines do not cover what the read may return.
  function bit piece_versions(hyd_wr_event ev, longint rs, longint rend,
                              output line_data_t without_piece, output line_data_t with_piece);
    hyd_line_rec r;
    hyd_wr_event prior[$];
    bit live;
    without_piece = baseline(ev.line);
    with_piece = without_piece;
    if (!lines.exists(ev.line)) return 0;
    r = lines[ev.line];
    live = 0;
    foreach (r.events[i]) begin
      if (r.events[i] == ev) live = 1;
      else if (before_read(r.events[i], rs)) prior.push_back(r.events[i]);
      else if (r.events[i].s < rend) return 0;
    end
    if (!apply_pieces(r.base, prior, without_piece)) return 0;

    // A piece that is no longer live was folded into the line or covered by a later one, so it
    // is in both
    if (live) prior.push_back(ev);
    return apply_pieces(r.base, prior, with_piece);
  endfunction

  // Each byte takes the value of the piece that every other piece writing it is ordered before
  function bit apply_pieces(line_data_t base, hyd_wr_event pieces[$], output line_data_t d);
    d = base;
    for (int b = 0; b < LineBytes; b++) begin
      int last;
      last = -1;
      foreach (pieces[i]) begin
        bit latest;
        if (!pieces[i].mask[b]) continue;
        latest = 1;
        foreach (pieces[j]) begin
          if (j != i && pieces[j].mask[b] && !ordered(pieces[j], pieces[i])) latest = 0;
        end
        if (latest) last = i;
      end
      if (last >= 0) d[b*8+:8] = pieces[last].data[b*8+:8];
      else foreach (pieces[i]) if (pieces[i].mask[b]) return 0;
    end
    return 1;
  endfunction

  // Fast path: a line with no write in flight has one value per byte
  function bit settled_line(line_t line, output line_data_t d);
    if (!lines.exists(line)) begin
      d = baseline(line);
      return 1;
    end
    d = lines[line].base;
    return lines[line].events.size() == 0;
  endfunction

  // Current value of a line when every write is done; 0 when a byte is still ambiguous
  function bit final_line(line_t line, output line_data_t d,
                          output bit [LineMaskWidth-1:0] ambiguous);
    byte unsigned values[$];
    ambiguous = '0;
    d = '0;
    for (int b = 0; b < LineBytes; b++) begin
      byte_candidates(line, b, tb_cycle + 1, tb_cycle + 2, values);
      d[b*8+:8] = values[0];
      if (values.size() > 1) ambiguous[b] = 1'b1;
    end
    return ambiguous == '0;
  endfunction

  // Memory must equal the flat model (after a flush)
  function int compare_memory(int max_report = 10);
    int mismatches;
    mismatches = 0;
    foreach (lines[l]) begin
      line_data_t   mem;
      byte unsigned values[$];
      mem = dram.read_line(l);
      for (int b = 0; b < LineBytes; b++) begin
        bit found;
        byte_candidates(l, b, tb_cycle + 1, tb_cycle + 2, values);
        found = 0;
        foreach (values[v]) if (values[v] == mem[b*8+:8]) found = 1;
        if (!found) begin
          mismatches++;
          if (mismatches <= max_report) begin
            tb_error($sformatf(
                     "memory byte %010h holds %02h, flat model expects %02h",
                     {l, 6'b0} + b,
                     mem[b*8+:8],
                     values[0]
                     ));
          end
        end
      end
    end
    return mismatches;
  endfunction
endclass
