// AXI4 master on one requester port

// Writes of every port by line, kept from their AW handshake until no open read can
// have been accepted before their B. The members are static because creating an object
// would draw a seed from the thread and move every later random draw of the test.
class hyd_line_writes;
  static hyd_axi_txn writes[line_t][$];

  static function void add(hyd_axi_txn t);
    line_t seen[$];
    for (int unsigned i = 0; i < t.beats(); i++) begin
      line_t line;
      line = t.beat_line(i);
      if (line inside {seen}) continue;
      seen.push_back(line);
      writes[line].push_back(t);
    end
  endfunction

  // A write of the line from any port, the read's own included, whose AW came before the
  // first R beat and whose B had not come by the read's AR handshake
  static function bit raced(hyd_axi_txn rd, longint first_r);
    line_t line;
    line = rd.first_line();
    if (!writes.exists(line)) return 0;
    for (int i = 0; i < writes[line].size(); i++) begin
      hyd_axi_txn w;
      w = writes[line][i];
      if (w.t_ax >= 0 && w.t_ax < first_r && (w.t_b < 0 || w.t_b > rd.t_ax)) return 1;
    end
    return 0;
  endfunction

  // Writes whose B came at or before the oldest open AR handshake
  static function void prune(longint oldest_ar);
    line_t done_lines[$];
    foreach (writes[line]) begin
      for (int i = writes[line].size() - 1; i >= 0; i--) begin
        if (writes[line][i].t_b >= 0 && writes[line][i].t_b <= oldest_ar) writes[line].delete(i);
      end
      if (writes[line].size() == 0) done_lines.push_back(line);
    end
    foreach (done_lines[i]) writes.delete(done_lines[i]);
  endfunction

  static function void clear();
    writes.delete();
  endfunction
endclass

class hyd_req_bfm;
  virtual hyd_req_if vif;
  int port;
  hyd_scoreboard sb;
  hyd_ref_model model;
  hyd_dram dram;

  // Knobs
  int unsigned r_ready_percent = 100;
  int unsigned b_ready_percent = 100;
  int unsigned ax_valid_percent = 100;
  int unsigned w_valid_percent = 100;
  int unsigned w_lead_percent = 50;
  int unsigned max_reads = 64;
  int unsigned max_writes = 64;

  // Queues
  hyd_axi_txn aw_q[$];
  hyd_axi_txn w_q[$];
  hyd_axi_txn wr_out[$];
  hyd_axi_txn ar_q[$];
  hyd_axi_txn rd_out[$];
  bit aw_pending;
  bit ar_pending;
  bit w_pending;
  bit w_lead_ok;
  longint lead_uid;
  int unsigned w_beat;

  // Response tracking
  bit r_prev_valid;
  bit r_prev_hs;
  longint r_start;
  hyd_req_r_t r_prev;
  bit b_prev_valid;
  bit b_prev_hs;
  longint b_start;
  hyd_req_b_t b_prev;
  hyd_axi_txn r_open;

  // Figures
  longint piece_cycle[$];
  byte piece_kind[$];
  longint reads_done;
  longint writes_done;
  longint hit_count;
  longint miss_count;
  longint raced_count;
  longint hit_wait_sum;
  longint hit_wait_max;
  longint hit_wait_from_valid_max;
  longint hit_over_limit;
  bit keep_hits;
  hyd_axi_txn hits[$];
  longint first_accept = -1;
  longint last_progress;

  function new(int port_index);
    port = port_index;
  endfunction

  function void push(hyd_axi_txn t);
    t.port = port;
    t.t_queued = tb_cycle;
    if (t.write) begin
      aw_q.push_back(t);
      w_q.push_back(t);
    end else begin
      ar_q.push_back(t);
    end
  endfunction

  // Ahead of everything queued, for an access in the first cycle after reset
  function void push_front(hyd_axi_txn t);
    t.port = port;
    t.t_queued = tb_cycle;
    if (t.write) begin
      aw_q.push_front(t);
      w_q.push_front(t);
    end else begin
      ar_q.push_front(t);
    end
  endfunction

  function int unsigned outstanding();
    return aw_q.size() + w_q.size() + wr_out.size() + ar_q.size() + rd_out.size();
  endfunction

  function bit idle();
    return outstanding() == 0;
  endfunction

  function void clear_figures();
    hit_count = 0;
    miss_count = 0;
    raced_count = 0;
    hit_wait_sum = 0;
    hit_wait_max = 0;
    hit_wait_from_valid_max = 0;
    hit_over_limit = 0;
    hits.delete();
    piece_cycle.delete();
    piece_kind.delete();
  endfunction

  // Forget everything in flight; the port is reset with the cache
  function void reset();
    aw_q.delete();
    w_q.delete();
    wr_out.delete();
    ar_q.delete();
    foreach (rd_out[i]) model.read_end(rd_out[i]);
    rd_out.delete();
    aw_pending = 0;
    ar_pending = 0;
    w_pending = 0;
    w_beat = 0;
    r_prev_valid = 0;
    r_prev_hs = 0;
    b_prev_valid = 0;
    b_prev_hs = 0;
    r_open = null;
    first_accept = -1;
    vif.req <= '0;
  endfunction

  function hyd_req_ax_t ax_of(hyd_axi_txn t);
    hyd_req_ax_t ax;
    ax.id = t.id;
    ax.addr = t.addr;
    ax.len = 8'(t.len);
    ax.size = t.size;
    ax.burst = t.burst;
    ax.lock = t.lock;
    ax.cache = t.cache;
    ax.prot = t.prot;
    ax.qos = t.qos;
    ax.region = t.region;
    ax.user = t.user;
    return ax;
  endfunction

  function void maybe_begin_write(hyd_axi_txn t);
    if (t.model_started || t.t_ax < 0 || t.t_first_w < 0) return;
    t.model_started = 1;
    model.write_begin(t, (t.t_ax > t.t_first_w) ? t.t_ax : t.t_first_w);
  endfunction

  function int find_oldest(ref hyd_axi_txn list[$], input bit [ReqIdWidth-1:0] id);
    foreach (list[i]) if (list[i].id == id) return i;
    return -1;
  endfunction

  // Handshakes of the cycle that ends now
  function void sample ();
    hyd_req_axi_req_t q;
    hyd_req_axi_rsp_t s;
    q = vif.req;
    s = vif.rsp;

    if (first_accept < 0 && (s.aw_ready || s.ar_ready)) first_accept = tb_cycle;

    // AW
    if (q.aw_valid && s.aw_ready) begin
      hyd_axi_txn t;
      t = aw_q.pop_front();
      t.t_ax = tb_cycle;
      wr_out.push_back(t);
      hyd_line_writes::add(t);
      aw_pending = 0;
      last_progress = tb_cycle;
      maybe_begin_write(t);
    end

    // W
    if (q.w_valid && s.w_ready) begin
      hyd_axi_txn t;
      t = w_q[0];
      if (w_beat == 0) t.t_first_w = tb_cycle;
      w_beat++;
      w_pending = 0;
      last_progress = tb_cycle;
      if (w_beat == t.beats()) begin
        t.t_wlast = tb_cycle;
        void'(w_q.pop_front());
        w_beat = 0;
      end
      maybe_begin_write(t);
    end

    // B
    if (s.b_valid) begin
      if (b_prev_valid && !b_prev_hs && s.b != b_prev) begin
        tb_error($sformatf("port %0d B changed while waiting for BREADY", port));
      end
      if (!b_prev_valid || b_prev_hs) b_start = tb_cycle;
      if (q.b_ready) begin
        int i;
        i = find_oldest(wr_out, s.b.id);
        if (i < 0) begin
          tb_error($sformatf("port %0d B with id %02h matches no write", port, s.b.id));
        end else begin
          hyd_axi_txn t;
          t = wr_out[i];
          wr_out.delete(i);
          if (t.t_wlast < 0) begin
            tb_error($sformatf("port %0d B before WLAST: %s", port, t.describe()));
          end
          if (!t.model_started) maybe_begin_write(t);
          t.t_b_valid = b_start;
          t.t_b = tb_cycle;
          t.bresp = s.b.resp;
          writes_done++;
          last_progress = tb_cycle;
          sb.write_done(t);
        end
      end
    end else if (b_prev_valid && !b_prev_hs) begin
      tb_error($sformatf("port %0d BVALID dropped without a handshake", port));
    end
    b_prev_valid = s.b_valid;
    b_prev_hs = s.b_valid && q.b_ready;
    b_prev = s.b;

    // AR
    if (q.ar_valid && s.ar_ready) begin
      hyd_axi_txn t;
      t = ar_q.pop_front();
      t.t_ax = tb_cycle;
      t.no_older_same_id = (find_oldest(rd_out, t.id) < 0);
      t.fill_pending_at_ar = dram.reads_pending.exists(t.first_line()) &&
          dram.reads_pending[t.first_line()] > 0;
      rd_out.push_back(t);
      ar_pending = 0;
      last_progress = tb_cycle;
      model.read_begin(t);
    end

    // R
    if (s.r_valid) begin
      if (r_prev_valid && !r_prev_hs && s.r != r_prev) begin
        tb_error($sformatf("port %0d R changed while waiting for RREADY", port));
      end
      if (!r_prev_valid || r_prev_hs) r_start = tb_cycle;
      if (q.r_ready) take_r_beat(s.r);
    end else if (r_prev_valid && !r_prev_hs) begin
      tb_error($sformatf("port %0d RVALID dropped without a handshake", port));
    end
    r_prev_valid = s.r_valid;
    r_prev_hs = s.r_valid && q.r_ready;
    r_prev = s.r;
  endfunction

  function void take_r_beat(hyd_req_r_t r);
    int i;
    hyd_axi_txn t;
    int unsigned index;
    i = find_oldest(rd_out, r.id);
    if (i < 0) begin
      tb_error($sformatf("port %0d R with id %02h matches no read", port, r.id));
      return;
    end
    t = rd_out[i];
    index = t.beats_done;
    last_progress = tb_cycle;

    // A line of a burst is never split by another burst
    if (r_open != null && r_open != t) begin
      tb_error($sformatf(
               "port %0d R beat of id %02h splits a line of %s", port, r.id, r_open.describe()));
    end
    r_open = null;
    if (index < t.len && (t.burst == BurstFixed || t.beat_line(
            index + 1
        ) == t.beat_line(
            index
        ))) begin
      r_open = t;
    end

    // One piece is read at one point, so every beat of a FIXED read carries the same bytes
    if (t.burst == BurstFixed && index > 0 && r.resp == RespOkay && t.rresp_seen[0] == RespOkay) begin
      strb_t lanes;
      lanes = t.lane_mask(0);
      for (int b = 0; b < StrbWidth; b++) begin
        if (lanes[b] && r.data[b*8+:8] != t.rdata_seen[0][b*8+:8]) begin
          tb_error($sformatf(
                   "port %0d FIXED read beat %0d differs from beat 0: %s", port, index, t.describe()
                   ));
          break;
        end
      end
    end

    if (r.last != (index == t.len)) begin
      tb_error($sformatf("port %0d RLAST %0d on beat %0d of %s", port, r.last, index, t.describe()
               ));
    end

    if (index == 0) begin
      t.t_first_r = r_start;
      if (t.no_older_same_id) begin
        if (hyd_line_writes::raced(t, r_start)) begin
          t.counted = CountRaced;
          raced_count++;
        end else if (t.fill_pending_at_ar || dram.line_was_fetched(t.first_line(), t.t_ax)) begin
          t.counted = CountMiss;
          miss_count++;
        end else begin
          longint wait_cycles;
          wait_cycles = r_start - t.t_ax;
          t.counted   = CountHit;
          hit_count++;
          hit_wait_sum += wait_cycles;
          if (wait_cycles > hit_wait_max) hit_wait_max = wait_cycles;
          if (r_start - t.t_ax_valid > hit_wait_from_valid_max) begin
            hit_wait_from_valid_max = r_start - t.t_ax_valid;
          end
          if (wait_cycles > MaxHitWait) hit_over_limit++;
          if (keep_hits) hits.push_back(t);
        end
      end
    end
    if (keep_hits && (index == 0 || t.beat_line(index) != t.beat_line(index - 1))) begin
      piece_cycle.push_back(r_start);
      piece_kind.push_back(index != 0 ? 2 : (t.no_older_same_id ? 0 : 1));
    end
    t.rbeat_cycle.push_back(r_start);
    sb.read_beat(t, index, r.data, r.resp, r_start);
    t.beats_done++;
    if (t.beats_done == t.beats()) begin
      t.t_last_r = tb_cycle;
      rd_out.delete(i);
      reads_done++;
      sb.read_done(t);
    end
  endfunction

  // Outputs for the coming cycle
  function void drive();
    hyd_req_axi_req_t q;
    q = vif.req;

    if (!aw_pending) begin
      if (aw_q.size() > 0 && wr_out.size() < max_writes && chance(ax_valid_percent)) begin
        aw_pending = 1;
        q.aw = ax_of(aw_q[0]);
      end
    end
    q.aw_valid = aw_pending;

    if (!w_pending && w_q.size() > 0) begin
      hyd_axi_txn t;
      t = w_q[0];
      if (lead_uid != t.uid) begin
        lead_uid  = t.uid;
        w_lead_ok = chance(w_lead_percent);
      end
      if ((t.t_ax >= 0 || w_lead_ok) && chance(w_valid_percent)) begin
        w_pending = 1;
        q.w.data  = t.wdata[w_beat];
        q.w.strb  = t.wstrb[w_beat];
        q.w.last  = (w_beat == t.len);
      end
    end
    q.w_valid = w_pending;

    if (!ar_pending) begin
      if (ar_q.size() > 0 && rd_out.size() < max_reads && chance(ax_valid_percent)) begin
        ar_pending = 1;
        ar_q[0].t_ax_valid = tb_cycle;
        q.ar = ax_of(ar_q[0]);
      end
    end
    q.ar_valid = ar_pending;

    q.r_ready  = chance(r_ready_percent);
    q.b_ready  = chance(b_ready_percent);
    vif.req <= q;
  endfunction
endclass
