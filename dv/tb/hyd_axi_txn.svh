// One AXI4 burst on a requester port

typedef struct {
  int unsigned burst_kind_weight[3];  // FIXED, INCR, WRAP
  int unsigned narrow_percent;
  int unsigned unaligned_percent;
  int unsigned max_lines;
  int unsigned id_count;
  int unsigned user_percent;
  int unsigned lock_percent;
  int unsigned full_strobe_percent;
} hyd_burst_knobs_t;

function automatic hyd_burst_knobs_t default_knobs();
  hyd_burst_knobs_t k;
  k.burst_kind_weight = '{15, 65, 20};
  k.narrow_percent = 30;
  k.unaligned_percent = 30;
  k.max_lines = 4;
  k.id_count = 8;
  k.user_percent = 30;
  k.lock_percent = 2;
  k.full_strobe_percent = 70;
  return k;
endfunction

// How the hit-wait figures took a read at its first beat
typedef enum bit [1:0] {
  CountNone,
  CountHit,
  CountMiss,
  CountRaced
} hyd_hit_count_e;

class hyd_axi_txn;
  static longint next_uid = 1;

  longint uid;
  int port;
  bit write;
  rand bit [ReqIdWidth-1:0] id;
  rand addr_t addr;
  rand bit [7:0] len;
  rand bit [2:0] size;
  rand bit [1:0] burst;
  rand bit lock;
  rand bit [3:0] cache;
  rand bit [2:0] prot;
  rand bit [3:0] qos;
  rand bit [3:0] region;
  rand bit [ReqUserWidth-1:0] user;

  // Draw choices, weighted by the knobs
  rand bit unaligned;
  rand bit whole_lines;
  rand bit has_user;
  rand bit full_strobes;
  hyd_burst_knobs_t knobs;

  beat_t wdata[$];
  strb_t wstrb[$];

  // Results and timestamps (cycles)
  longint t_queued;
  longint t_ax_valid = -1;
  longint t_ax = -1;
  longint t_first_w = -1;
  longint t_wlast = -1;
  longint t_b_valid = -1;
  longint t_b = -1;
  longint t_first_r = -1;
  longint t_last_r = -1;
  bit [1:0] bresp;
  int unsigned beats_done;
  bit no_older_same_id;
  bit fill_pending_at_ar;
  hyd_hit_count_e counted = CountNone;
  bit model_started;
  bit checked_exact;

  // Write events registered with the model, one per line piece
  hyd_wr_event events[$];

  // Directed expectations
  bit expect_slverr;
  bit allow_slverr;
  bit skip_data_check;
  bit [1:0] rresp_seen[$];
  longint rbeat_cycle[$];
  beat_t rdata_seen[$];

  // A write whose piece of the line this read returns whole or not at all, and the outcome
  // (1 with the piece, 0 without it, -1 neither or not checked)
  hyd_axi_txn whole_piece_of;
  int piece_seen = -1;

  function new();
    uid = next_uid++;
    cache = 0;
    prot = 0;
    qos = 0;
    region = 0;
    lock = 0;
    user = 0;
    knobs = default_knobs();
  endfunction

  function int unsigned beats();
    return len + 1;
  endfunction

  function int unsigned bytes_per_beat();
    return 1 << size;
  endfunction

  // Address of beat i as AXI4 defines it
  function addr_t beat_addr(int unsigned i);
    addr_t aligned;
    longint unsigned nbytes;
    longint unsigned total;
    longint unsigned lower;
    longint unsigned a;
    nbytes  = 1 << size;
    aligned = addr & ~addr_t'(nbytes - 1);
    case (burst)
      BurstFixed: return addr;
      BurstWrap: begin
        total = nbytes * beats();
        lower = (addr / total) * total;
        a = addr + i * nbytes;
        if (a >= lower + total) a -= total;
        return addr_t'(a);
      end
      default: begin
        if (i == 0) return addr;
        return aligned + addr_t'(i * nbytes);
      end
    endcase
  endfunction

  // Byte lanes of beat i
  function void beat_lanes(int unsigned i, output int unsigned lo, output int unsigned hi);
    addr_t a;
    addr_t aligned;
    a = beat_addr(i);
    aligned = a & ~addr_t'(bytes_per_beat() - 1);
    lo = a % BeatBytes;
    hi = (aligned % BeatBytes) + bytes_per_beat() - 1;
  endfunction

  function strb_t lane_mask(int unsigned i);
    int unsigned lo;
    int unsigned hi;
    strb_t m;
    beat_lanes(i, lo, hi);
    m = '0;
    for (int unsigned b = lo; b <= hi; b++) m[b] = 1'b1;
    return m;
  endfunction

  function line_t beat_line(int unsigned i);
    addr_t a;
    a = beat_addr(i);
    return a[AddrWidth-1:LineOffsetWidth];
  endfunction

  function line_t first_line();
    return beat_line(0);
  endfunction

  // AXI4 rules
  constraint axi_legal_c {
    burst inside {BurstFixed, BurstIncr, BurstWrap};
    (1 << size) <= BeatBytes;
    burst == BurstFixed -> len <= 15;
    burst == BurstWrap -> len inside {1, 3, 7, 15};
    burst == BurstWrap -> (addr[4:0] & ((5'd1 << size) - 5'd1)) == 0;
    burst == BurstIncr ->
    ({20'd0, addr[11:0] & ~((12'd1 << size) - 12'd1)}) + ((len + 1) << size) <= 4096;
  }

  // Stimulus shape
  constraint shape_c {
    burst == BurstFixed -> len <= 3;
    burst != BurstWrap && !unaligned -> (addr[4:0] & ((5'd1 << size) - 5'd1)) == 0;
    burst != BurstFixed -> ((len + 1) << size) <= 64 * knobs.max_lines;
    !has_user -> user == 0;
  }

  // Full lines are common, so that write allocation without a fill is covered
  constraint whole_lines_c {
    burst == BurstIncr && size == 5 && whole_lines -> addr[5:0] == 0 && len[0] == 1'b1;
  }

  // Knob weights
  constraint weights_c {
    burst dist {
      BurstFixed := knobs.burst_kind_weight[0],
      BurstIncr  := knobs.burst_kind_weight[1],
      BurstWrap  := knobs.burst_kind_weight[2]
    };
    size dist {
      [0 : 4] :/ knobs.narrow_percent,
      5 := 100 - knobs.narrow_percent
    };
    unaligned dist {
      1 := knobs.unaligned_percent,
      0 := 100 - knobs.unaligned_percent
    };
    whole_lines dist {
      1 := 50,
      0 := 50
    };
    lock dist {
      1 := knobs.lock_percent,
      0 := 100 - knobs.lock_percent
    };
    has_user dist {
      1 := knobs.user_percent,
      0 := 100 - knobs.user_percent
    };
    full_strobes dist {
      1 := knobs.full_strobe_percent,
      0 := 100 - knobs.full_strobe_percent
    };
  }

  function void post_randomize();
    if (write) fill_beats(full_strobes);
  endfunction

  // Fill in a random legal burst; base and span bound the start address
  function void make_random(bit is_write, addr_t base, longint unsigned span, hyd_burst_knobs_t k);
    addr_t last;
    last  = base + addr_t'(span - 1);
    write = is_write;
    knobs = k;

`ifdef HYD_HAND_DRAW
    draw_by_hand(base, span, k);
`else
    // Only the window and the ID count go inline. Verilator draws every value
    // of an inline dist alike, and there it shifts by the old value of size.
    if (!randomize() with {
          id < k.id_count;
          addr >= base;
          addr <= last;
        }) begin
      tb_error($sformatf("no legal burst at %010h span %0d: %s", base, span, describe()));
    end
`endif
  endfunction

`ifdef HYD_HAND_DRAW
  // The same rules as the constraints, drawn step by step. The coverage build
  // uses this, because its simulator hands every randomize() call to an
  // external solver, which made the coverage runs several times slower.
  function void draw_by_hand(addr_t base, longint unsigned span, hyd_burst_knobs_t k);
    int unsigned pick;
    int unsigned total_weight;
    longint unsigned nbytes;
    longint unsigned max_bytes;
    longint unsigned max_beats;
    addr_t page_end;
    id = ReqIdWidth'($urandom_range(k.id_count - 1, 0));
    total_weight = k.burst_kind_weight[0] + k.burst_kind_weight[1] + k.burst_kind_weight[2];
    pick = $urandom_range(total_weight - 1, 0);
    if (pick < k.burst_kind_weight[0]) burst = BurstFixed;
    else if (pick < k.burst_kind_weight[0] + k.burst_kind_weight[1]) burst = BurstIncr;
    else burst = BurstWrap;
    size = chance(k.narrow_percent) ? 3'($urandom_range(4, 0)) : 3'd5;
    nbytes = 1 << size;
    addr = base + addr_t'($urandom_range(32'(span - 1), 0));
    max_bytes = 64 * k.max_lines;
    case (burst)
      BurstWrap: begin
        len = 8'((1 << $urandom_range(4, 1)) - 1);
        while ((longint'(len) + 1) * nbytes > max_bytes && len > 1) len = 8'((len + 1) / 2 - 1);
        addr = addr & ~addr_t'(nbytes - 1);
      end
      BurstFixed: begin
        len = 8'($urandom_range(3, 0));
        if (!chance(k.unaligned_percent)) addr = addr & ~addr_t'(nbytes - 1);
      end
      default: begin
        if (!chance(k.unaligned_percent)) addr = addr & ~addr_t'(nbytes - 1);
        max_beats = max_bytes / nbytes;
        if (max_beats > 256) max_beats = 256;
        if (size == 5 && chance(50)) begin
          addr = addr & ~addr_t'(63);
          len  = 8'(2 * $urandom_range(k.max_lines, 1) - 1);
        end else begin
          len = 8'($urandom_range(32'(max_beats - 1), 0));
        end
        page_end = (addr | addr_t'(12'hfff));
        while (len > 0 && beat_addr(len) > page_end) len--;
      end
    endcase
    lock = chance(k.lock_percent);
    cache = 4'($urandom);
    prot = 3'($urandom);
    qos = 4'($urandom);
    region = 4'($urandom);
    user = chance(k.user_percent) ? ReqUserWidth'($urandom) : '0;
    if (write) fill_write_data(k.full_strobe_percent);
  endfunction
`endif

  // Data and strobes of every beat, strobes inside the lanes
  function void fill_write_data(int unsigned full_strobe_percent);
    fill_beats(chance(full_strobe_percent));
  endfunction

  function void fill_beats(bit full);
    wdata.delete();
    wstrb.delete();
    for (int unsigned i = 0; i < beats(); i++) begin
      beat_t d;
      strb_t s;
      for (int w = 0; w < DataWidth / 32; w++) d[w*32+:32] = $urandom;
      s = lane_mask(i);
      if (!full) s = s & strb_t'({$urandom, $urandom, $urandom, $urandom});
      wdata.push_back(d);
      wstrb.push_back(s);
    end
  endfunction

  // Single full-line burst helpers for directed tests
  function void make_line(bit is_write, addr_t line_addr, int unsigned lines = 1);
    write = is_write;
    addr = line_addr & ~addr_t'(63);
    size = 5;
    burst = BurstIncr;
    len = 2 * lines - 1;
    id = 0;
    if (write) fill_write_data(100);
  endfunction

  function string describe();
    string s;
    s = $sformatf(
        "%s port %0d id %0h addr %010h len %0d size %0d burst %0d user %0h uid %0d",
        write ? "write" : "read",
        port,
        id,
        addr,
        len,
        size,
        burst,
        user,
        uid
    );
    return s;
  endfunction
endclass
