// Partition, window and maintenance view of the reference model, and the steps that the
// partition, flush, stash, error and register tests share

// Register offsets of the register map
localparam bit [11:0] OffId = 12'h000;
localparam bit [11:0] OffVersion = 12'h004;
localparam bit [11:0] OffGeometry0 = 12'h008;
localparam bit [11:0] OffGeometry1 = 12'h00c;
localparam bit [11:0] OffBankmap = 12'h010;
localparam bit [11:0] OffDefaultPart = 12'h020;
localparam bit [11:0] OffMaintCmd = 12'h040;
localparam bit [11:0] OffMaintStatus = 12'h044;
localparam bit [11:0] OffMaintBaseLo = 12'h048;
localparam bit [11:0] OffMaintBaseHi = 12'h04c;
localparam bit [11:0] OffMaintLimitLo = 12'h050;
localparam bit [11:0] OffMaintLimitHi = 12'h054;
localparam bit [11:0] OffErrStatus = 12'h060;
localparam bit [11:0] OffErrLogInfo = 12'h064;
localparam bit [11:0] OffErrLogAddrLo = 12'h068;
localparam bit [11:0] OffErrLogAddrHi = 12'h06c;
localparam bit [11:0] OffErrInject = 12'h070;
localparam bit [11:0] OffErrCount = 12'h080;
localparam bit [11:0] OffIrqEnable = 12'h0a0;
localparam bit [11:0] OffIrqStatus = 12'h0a4;
localparam bit [11:0] OffPartWays = 12'h100;
localparam bit [11:0] OffPartDirtyCap = 12'h104;
localparam bit [11:0] OffPartHighWm = 12'h108;
localparam bit [11:0] OffPartStashLimit = 12'h10c;
localparam bit [11:0] OffCqwinBaseLo = 12'h200;
localparam bit [11:0] OffCqwinBaseHi = 12'h204;
localparam bit [11:0] OffCqwinCtrl = 12'h208;
localparam bit [11:0] OffCntValid = 12'h400;
localparam bit [11:0] OffCntDirty = 12'h404;
localparam bit [11:0] OffCntStash = 12'h408;
localparam bit [11:0] OffCntReadHit = 12'h40c;
localparam bit [11:0] OffCntReadMiss = 12'h410;
localparam int unsigned PartStride = 'h10;
localparam int unsigned WinStride = 'h10;
localparam int unsigned CntStride = 'h20;

// Field values
localparam int unsigned OpClean = 0;
localparam int unsigned OpCleanInv = 1;
localparam int unsigned OpFlushAll = 2;
localparam int unsigned ScopeAllLines = 0;
localparam int unsigned ScopePartition = 1;
localparam int unsigned ScopeAddrRange = 2;
localparam bit [31:0] MaintStart = 32'h8000_0000;
localparam int unsigned StatusBusy = 0;
localparam int unsigned StatusDone = 1;
localparam int unsigned StatusFlushDone = 2;
localparam int unsigned StatusPowerFail = 3;
localparam int unsigned ErrKindCorrected = 1;
localparam int unsigned ErrKindUncorrectable = 2;
localparam int unsigned ErrKindTagParity = 3;
localparam int unsigned ErrKindFill = 4;
localparam int unsigned ErrKindWrite = 5;

// Sizes of the build as the specification gives them
localparam int unsigned SliceShift = $clog2(NumSlices);
localparam int unsigned LinesPerSlice = Cfg.SetsPerSlice * Cfg.NumWays;
localparam int unsigned CacheLines = NumSlices * LinesPerSlice;
localparam int unsigned MaxLineLimit = 20'hf_ffff;
// Cycles a count may take to follow the last B, with margin over the tens that
// the specification allows
localparam int unsigned CountSettleCycles = 200;

// AxUSER of a tagged request
function automatic bit [ReqUserWidth-1:0] part_user(int unsigned part, bit stash_hint = 0);
  return {stash_hint, 1'b1, 4'(part)};
endfunction

class hyd_line_state;
  bit valid;
  bit dirty;
  bit stash;
  int owner;
  int slice;
endclass

// Per-partition accounting. Lines are followed one by one, which is exact as long as a test
// keeps every set within the ways it may use, so nothing is evicted behind the model.
class hyd_part_model;
  bit [15:0] ways[NumPartitions];
  bit [15:0] stash_ways[NumPartitions];
  int unsigned cap[NumPartitions];
  int unsigned high_wm[NumPartitions];
  int unsigned stash_limit[NumPartitions];
  bit win_en[NumWindows];
  addr_t win_base[NumWindows];
  int unsigned win_size_log2[NumWindows];
  int unsigned win_part[NumWindows];
  int unsigned win_event[NumWindows];
  int unsigned default_part[MaxReqPorts];
  bit write_through_all;
  hyd_line_state lines[line_t];
  int unsigned count_valid[NumPartitions][MaxSlices];
  int unsigned count_dirty[NumPartitions][MaxSlices];
  int unsigned count_stash[NumPartitions][MaxSlices];

  function new();
    reset();
  endfunction

  function void reset();
    for (int p = 0; p < NumPartitions; p++) begin
      ways[p] = (p == 0) ? 16'hffff : 16'h0;
      stash_ways[p] = 0;
      cap[p] = CacheLines;
      high_wm[p] = CacheLines;
      stash_limit[p] = CacheLines;
      for (int s = 0; s < MaxSlices; s++) begin
        count_valid[p][s] = 0;
        count_dirty[p][s] = 0;
        count_stash[p][s] = 0;
      end
    end
    for (int n = 0; n < NumWindows; n++) begin
      win_en[n] = 0;
      win_base[n] = 0;
      win_size_log2[n] = 6;
      win_part[n] = 0;
      win_event[n] = 0;
    end
    foreach (default_part[p]) default_part[p] = 0;
    write_through_all = 0;
    lines.delete();
  endfunction

  function int unsigned share(int unsigned limit);
    return limit >> SliceShift;
  endfunction

  function int window_of(addr_t a);
    for (int n = 0; n < NumWindows; n++) begin
      if (win_en[n] && (a >> win_size_log2[n]) == (win_base[n] >> win_size_log2[n])) return n;
    end
    return -1;
  endfunction

  // Partition of a line request, and whether it allocates a stash line
  function void classify(int port, addr_t a, bit [ReqUserWidth-1:0] user, output int part,
                         output bit stash, output int win);
    win = window_of(a);
    if (win >= 0) begin
      part  = win_part[win];
      stash = 1;
    end else if (user[UserPartValidBit]) begin
      part  = user[3:0];
      stash = user[UserStashBit];
    end else begin
      part  = default_part[port];
      stash = user[UserStashBit];
    end
  endfunction

  function void put(line_t l, hyd_line_state st);
    hyd_line_state old;
    if (lines.exists(l)) begin
      old = lines[l];
      if (old.valid) begin
        count_valid[old.owner][old.slice]--;
        if (old.dirty) count_dirty[old.owner][old.slice]--;
        if (old.stash) count_stash[old.owner][old.slice]--;
      end
      lines.delete(l);
    end
    if (st == null || !st.valid) return;
    lines[l] = st;
    count_valid[st.owner][st.slice]++;
    if (st.dirty) count_dirty[st.owner][st.slice]++;
    if (st.stash) count_stash[st.owner][st.slice]++;
  endfunction

  function bit dirty_allowed(int owner, int slice);
    return !write_through_all && count_dirty[owner][slice] < share(cap[owner]);
  endfunction

  // One line piece performed at its slice
  function void access (int port, addr_t a, bit [ReqUserWidth-1:0] user, bit write);
    line_t l;
    int part;
    int win;
    int slice;
    bit stash;
    hyd_line_state st;
    l = a[AddrWidth-1:LineOffsetWidth];
    slice = slice_of(a);
    classify(port, a, user, part, stash, win);
    if (!lines.exists(l)) begin
      if (ways[part] == 0) return;
      st = new();
      st.valid = 1;
      st.owner = part;
      st.slice = slice;
      st.stash = stash && ((stash_ways[part] & ways[part]) != 0) &&
                 count_stash[part][slice] < share(stash_limit[part]);
      st.dirty = write && dirty_allowed(part, slice);
      put(l, st);
    end else if (write && !lines[l].dirty) begin
      st = new();
      st.valid = 1;
      st.owner = lines[l].owner;
      st.slice = slice;
      st.stash = lines[l].stash;
      st.dirty = dirty_allowed(st.owner, slice);
      put(l, st);
    end
  endfunction

  function bit in_scope(line_t l, int unsigned scope, int unsigned part, line_t base, line_t limit);
    case (scope)
      ScopePartition: return lines[l].owner == part;
      ScopeAddrRange: return l >= base && l <= limit;
      default: return 1;
    endcase
  endfunction

  // Effect of a finished maintenance operation on the lines it covered
  function void maint_done(int unsigned op, int unsigned scope, int unsigned part, line_t base,
                           line_t limit);
    line_t todo[$];
    foreach (lines[l]) begin
      if (op == OpFlushAll || in_scope(l, scope, part, base, limit)) todo.push_back(l);
    end
    foreach (todo[i]) begin
      hyd_line_state st;
      st = new();
      st.valid = (op != OpCleanInv);
      st.dirty = 0;
      st.stash = lines[todo[i]].stash;
      st.owner = lines[todo[i]].owner;
      st.slice = lines[todo[i]].slice;
      put(todo[i], st);
    end
  endfunction

  function void forget(line_t l);
    put(l, null);
  endfunction

  function int unsigned total(int unsigned kind, int unsigned part);
    int unsigned n;
    n = 0;
    for (int s = 0; s < NumSlices; s++) begin
      case (kind)
        0: n += count_valid[part][s];
        1: n += count_dirty[part][s];
        default: n += count_stash[part][s];
      endcase
    end
    return n;
  endfunction
endclass

// Common steps of the partition, flush, stash, error and register tests
class hyd_test_ext extends hyd_test_base;
  hyd_part_model pm;

  // Monitors
  bit monitors_on;
  bit flush_check_on = 1;
  longint flush_rises;
  longint flush_rise_cycle = -1;
  int unsigned flush_mismatches;
  longint event_cycles[NumEvents][$];
  longint mem_b_seen;
  longint last_mem_b = -1;
  longint watch_b_cycle[line_t];
  int watch_pending[line_t];
  bit [31:0] last_rdata;
  bit snap_watch[line_t];
  line_data_t snap[line_t];
  int unsigned cap_checks;

  function new(hyd_env e);
    super.new(e);
    pm = new();
  endfunction

  task body();
  endtask

  // Flush, event and memory monitors, run once per cycle after the agents have sampled
  task start_monitors();
    if (monitors_on) return;
    monitors_on = 1;
    fork
      forever begin
        @(negedge env.ctrl.clk_i);
        #1.1;
        monitor_cycle(tb_cycle - 1);
      end
    join_none
  endtask

  function void monitor_cycle(longint c);
    longint b;
    if (env.ctrl.rst_n !== 1'b1) return;
    for (int e = 0; e < NumEvents; e++)
    if (env.ctrl.event_pulse[e] === 1'b1) event_cycles[e].push_back(c);
    b = 0;
    foreach (env.mem[m]) b += env.mem[m].b_count;
    if (b != mem_b_seen) begin
      mem_b_seen = b;
      last_mem_b = c;
    end
    foreach (watch_b_cycle[l]) begin
      int pending;
      pending = env.dram.writes_pending.exists(l) ? env.dram.writes_pending[l] : 0;
      if (watch_b_cycle[l] < 0 && watch_pending[l] > 0 && pending == 0) watch_b_cycle[l] = c;
      watch_pending[l] = pending;
    end
    if (env.ctrl.flush_done === 1'b1 && flush_rise_cycle < 0) begin
      flush_rise_cycle = c;
      flush_rises++;
      foreach (snap_watch[l]) snap[l] = env.dram.read_line(l);
      if (flush_check_on) begin
        int unsigned n;
        n = compare_memory_at(c, "at the rise of flush_done");
        flush_mismatches += n;
        tb_info($sformatf(
                "flush_done rose; memory compared with the flat model, %0d bytes differ", n));
      end
    end
    if (env.ctrl.flush_done !== 1'b1) flush_rise_cycle = -1;
  endfunction

  // Memory holds every write whose B was received before cycle c
  function int unsigned compare_memory_at(longint c, string why, int unsigned max_report = 8);
    int unsigned mismatches;
    mismatches = 0;
    foreach (env.model.lines[l]) begin
      line_data_t mem;
      bit [WordsPerLine-1:0] poison;
      mem = env.dram.read_line(l);
      poison = env.dram.read_poison(l);
      for (int b = 0; b < LineBytes; b++) begin
        byte unsigned values[$];
        bit found;
        if (poison[b/8]) continue;
        env.model.byte_candidates(l, b, c, c + 1, values);
        found = 0;
        foreach (values[v]) if (values[v] == mem[b*8+:8]) found = 1;
        if (!found) begin
          mismatches++;
          if (mismatches <= max_report) begin
            tb_error($sformatf(
                     "%s: memory byte %010h holds %02h, the flat model expects %02h (%s)",
                     why,
                     {l, 6'b0} + b,
                     mem[b*8+:8],
                     values[0],
                     last_write_of(
                         l, b
                     )
                     ));
          end
        end
      end
    end
    return mismatches;
  endfunction

  // When the last write of a byte was acknowledged, for reports
  function string last_write_of(line_t l, int unsigned b);
    longint e;
    e = -1;
    foreach (env.model.lines[l].events[i]) begin
      if (env.model.lines[l].events[i].mask[b] && env.model.lines[l].events[i].e > e)
        e = env.model.lines[l].events[i].e;
    end
    if (e < 0) return "its last write was folded into the model earlier";
    return $sformatf("last write's B in cycle %0d", e);
  endfunction

  // Memory holds the model's settled value of one line
  function bit memory_matches(line_t l);
    line_data_t d;
    bit [LineMaskWidth-1:0] ambiguous;
    void'(env.model.final_line(l, d, ambiguous));
    return env.dram.read_line(l) == d;
  endfunction

  // After an error that loses cached bytes, the line is what memory holds
  function void resync_line(line_t l);
    if (env.model.lines.exists(l)) env.model.lines.delete(l);
    if (env.model.open_lines.exists(l)) env.model.open_lines.delete(l);
    env.model.reset_image[l] = env.dram.read_line(l);
    pm.forget(l);
  endfunction

  // APB access that records the first access-phase cycle and the handshake cycle
  task apb_access(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                  output bit err, output longint access_cycle, output longint done_cycle,
                  input bit [3:0] strb = 4'hf, input int unsigned limit = 200000);
    hyd_apb_req_t q;
    int unsigned  waited;
    @(negedge env.ctrl.clk_i);
    q = '0;
    q.psel = 1'b1;
    q.pwrite = write;
    q.paddr = addr;
    q.pwdata = wdata;
    q.pstrb = write ? strb : 4'h0;
    env.apb.vif.req = q;
    @(negedge env.ctrl.clk_i);
    q.penable = 1'b1;
    env.apb.vif.req = q;
    access_cycle = tb_cycle;
    waited = 0;
    rdata = '0;
    err = 1'b0;
    done_cycle = -1;
    forever begin
      #1.05;
      if (env.ctrl.rst_n !== 1'b1) begin
        tb_info($sformatf("APB access at %03h abandoned by reset", addr));
        break;
      end
      if (env.apb.vif.rsp.pready === 1'b1) begin
        rdata = env.apb.vif.rsp.prdata;
        err = env.apb.vif.rsp.pslverr;
        done_cycle = tb_cycle - 1;
        break;
      end
      waited++;
      if (waited > limit) begin
        tb_error(
            $sformatf(
            "APB %s at %03h: no PREADY after %0d cycles", write ? "write" : "read", addr, waited));
        break;
      end
      @(negedge env.ctrl.clk_i);
    end
    @(negedge env.ctrl.clk_i);
    env.apb.vif.req = '0;
  endtask

  task wr(bit [11:0] addr, bit [31:0] data, bit expect_err = 0, bit [3:0] strb = 4'hf);
    bit [31:0] unused;
    bit err;
    longint a;
    longint d;
    apb_access(1, addr, data, unused, err, a, d, strb);
    if (err !== expect_err) begin
      tb_error($sformatf(
               "APB write %03h = %08h: PSLVERR %0d, expected %0d", addr, data, err, expect_err));
    end
  endtask

  task rd(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit err;
    longint a;
    longint d;
    apb_access(0, addr, 0, data, err, a, d);
    last_rdata = data;
    if (err !== expect_err) begin
      tb_error($sformatf("APB read %03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
  endtask

  task expect_reg(bit [11:0] addr, bit [31:0] value, bit [31:0] mask = '1, string what = "");
    bit [31:0] data;
    rd(addr, data);
    if ((data & mask) !== (value & mask)) begin
      tb_error($sformatf(
               "%s register %03h reads %08h, expected %08h under mask %08h",
               what,
               addr,
               data,
               value,
               mask
               ));
    end
  endtask

  // Partition and window set-up, mirrored in the model
  task set_part(int unsigned p, bit [15:0] ways, bit [15:0] stash_ways = 0,
                int unsigned cap = CacheLines, int unsigned high_wm = MaxLineLimit,
                int unsigned stash_limit = CacheLines);
    wr(OffPartWays + PartStride * p, {stash_ways, ways});
    wr(OffPartDirtyCap + PartStride * p, cap);
    wr(OffPartHighWm + PartStride * p, high_wm);
    wr(OffPartStashLimit + PartStride * p, stash_limit);
    pm.ways[p] = ways;
    pm.stash_ways[p] = stash_ways;
    pm.cap[p] = cap;
    pm.high_wm[p] = high_wm;
    pm.stash_limit[p] = stash_limit;
  endtask

  task set_window(int unsigned n, addr_t base, int unsigned size_log2, int unsigned part,
                  int unsigned event_id, bit enable = 1);
    wr(OffCqwinCtrl + WinStride * n, {3'b0, 5'(event_id), 4'b0, 4'(part), 3'b0, 5'(size_log2), 8'h0
       });
    wr(OffCqwinBaseLo + WinStride * n, {base[31:6], 6'b0});
    wr(OffCqwinBaseHi + WinStride * n, {24'b0, base[39:32]});
    if (enable)
      wr(OffCqwinCtrl + WinStride * n, {
         3'b0, 5'(event_id), 4'b0, 4'(part), 3'b0, 5'(size_log2), 7'h0, 1'b1});
    pm.win_en[n] = enable;
    pm.win_base[n] = base;
    pm.win_size_log2[n] = size_log2;
    pm.win_part[n] = part;
    pm.win_event[n] = event_id;
  endtask

  task set_default_part(int unsigned port, int unsigned part);
    wr(OffDefaultPart + 4 * port, part);
    pm.default_part[port] = part;
  endtask

  // Starts an operation; the handshake cycle of the START write is returned
  task maint_start(int unsigned op, int unsigned scope, int unsigned part, output longint start,
                   input addr_t base = 0, input addr_t limit = 0, input bit expect_err = 0);
    bit [31:0] unused;
    bit err;
    longint a;
    if (scope == ScopeAddrRange) begin
      wr(OffMaintBaseLo, {base[31:6], 6'b0});
      wr(OffMaintBaseHi, {24'b0, base[39:32]});
      wr(OffMaintLimitLo, {limit[31:6], 6'b0});
      wr(OffMaintLimitHi, {24'b0, limit[39:32]});
    end
    apb_access(1, OffMaintCmd, MaintStart | (32'(part) << 8) | (32'(scope) << 4) | 32'(op), unused,
               err, a, start);
    if (err !== expect_err) begin
      tb_error($sformatf(
               "MAINT_CMD op %0d scope %0d: PSLVERR %0d, expected %0d", op, scope, err, expect_err
               ));
    end
  endtask

  task wait_maint_done(int unsigned limit = 100000);
    bit [31:0] status;
    longint start;
    start = tb_cycle;
    forever begin
      rd(OffMaintStatus, status);
      if (!status[StatusBusy] && status[StatusDone]) break;
      if (tb_cycle - start > limit) begin
        tb_error(
            $sformatf(
            "maintenance operation not done after %0d cycles (MAINT_STATUS %08h)", limit, status));
        break;
      end
      env.wait_cycles(8);
    end
  endtask

  // Runs one operation to its end and updates the model
  task maint(int unsigned op, int unsigned scope = ScopeAllLines, int unsigned part = 0,
             addr_t base = 0, addr_t limit = 0, int unsigned max_cycles = 100000);
    longint start;
    longint rises;
    longint took;
    rises = flush_rises;
    maint_start(op, scope, part, start, base, limit);
    if (op == OpFlushAll) wait_flush_rise(rises, start, max_cycles, took);
    wait_maint_done(max_cycles);
    pm.maint_done(op, scope, part, base[AddrWidth-1:LineOffsetWidth],
                  limit[AddrWidth-1:LineOffsetWidth]);
  endtask

  // Waits for the next rise of flush_done after the count given
  task wait_flush_rise(longint rises_before, longint from_cycle, longint limit,
                       output longint took);
    while (flush_rises == rises_before) begin
      env.wait_cycles(1);
      if (tb_cycle - from_cycle > limit) begin
        tb_error($sformatf("flush_done did not rise within %0d cycles", limit));
        took = -1;
        return;
      end
    end
    took = flush_rise_cycle - from_cycle;
  endtask

  task wait_memory_idle(int unsigned settle = 20);
    int unsigned quiet;
    quiet = 0;
    while (quiet < settle) begin
      env.wait_cycles(1);
      if (env.memory_idle()) quiet++;
      else quiet = 0;
    end
  endtask

  // The counts of full-line write misses follow their fill passes, which the
  // specification lets lag the last B by tens of cycles
  task quiesce();
    env.wait_ports_idle();
    wait_memory_idle();
    env.wait_cycles(CountSettleCycles);
  endtask

  // CNT_DIRTY never passes PART_DIRTY_CAP; with exact set, every count equals the model's
  task check_caps(string phase, bit exact = 0, int unsigned parts = 16);
    for (int p = 0; p < int'(parts); p++) begin
      bit [31:0] cap;
      bit [31:0] dirty;
      bit [31:0] valid;
      bit [31:0] stash;
      rd(OffPartDirtyCap + PartStride * p, cap);
      rd(OffCntDirty + CntStride * p, dirty);
      if (dirty > (pm.share(cap) << SliceShift)) begin
        tb_error($sformatf(
                 "%s: partition %0d has %0d dirty lines, cap %0d allows %0d",
                 phase,
                 p,
                 dirty,
                 cap,
                 pm.share(
                     cap
                 ) << SliceShift
                 ));
      end
      if (dirty > (pm.share(pm.cap[p]) << SliceShift)) begin
        tb_error($sformatf(
                 "%s: partition %0d has %0d dirty lines, the model's cap %0d allows %0d",
                 phase,
                 p,
                 dirty,
                 pm.cap[p],
                 pm.share(
                     pm.cap[p]
                 ) << SliceShift
                 ));
      end
      cap_checks++;
      if (exact) begin
        rd(OffCntValid + CntStride * p, valid);
        rd(OffCntStash + CntStride * p, stash);
        if (valid != pm.total(0, p) || dirty != pm.total(1, p) || stash != pm.total(2, p)) begin
          tb_error($sformatf(
                   "%s: partition %0d counts valid %0d dirty %0d stash %0d, the model has %0d %0d %0d",
                   phase,
                   p,
                   valid,
                   dirty,
                   stash,
                   pm.total(
                       0, p
                   ),
                   pm.total(
                       1, p
                   ),
                   pm.total(
                       2, p
                   )
                   ));
        end
      end
    end
  endtask

  task expect_counts(string phase, int unsigned p, int valid, int dirty, int stash = -1);
    bit [31:0] v;
    rd(OffCntValid + CntStride * p, v);
    if (valid >= 0 && v != valid)
      tb_error($sformatf("%s: CNT_VALID %0d reads %0d, expected %0d", phase, p, v, valid));
    rd(OffCntDirty + CntStride * p, v);
    if (dirty >= 0 && v != dirty)
      tb_error($sformatf("%s: CNT_DIRTY %0d reads %0d, expected %0d", phase, p, v, dirty));
    if (stash >= 0) begin
      rd(OffCntStash + CntStride * p, v);
      if (v != stash)
        tb_error($sformatf("%s: CNT_STASH %0d reads %0d, expected %0d", phase, p, v, stash));
    end
  endtask

  // Requests
  function hyd_axi_txn wr_line(int port, addr_t a, bit [ReqUserWidth-1:0] user = 0, bit zero = 0,
                               bit track = 1);
    hyd_axi_txn t;
    t = new();
    t.make_line(1, a, 1);
    t.user = user;
    if (zero) foreach (t.wdata[i]) t.wdata[i] = '0;
    env.req[port].push(t);
    if (track) pm.access(port, a, user, 1);
    return t;
  endfunction

  // One beat of nbytes at a, all inside one 32-byte beat
  function hyd_axi_txn wr_bytes(int port, addr_t a, int unsigned nbytes,
                                bit [ReqUserWidth-1:0] user = 0, bit track = 1);
    hyd_axi_txn t;
    strb_t s;
    beat_t d;
    t = new();
    t.write = 1;
    t.addr = a;
    t.size = 5;
    t.burst = BurstIncr;
    t.len = 0;
    t.id = 2;
    t.user = user;
    for (int w = 0; w < DataWidth / 32; w++) d[w*32+:32] = $urandom;
    s = '0;
    for (int unsigned b = 0; b < nbytes; b++) s[(a%BeatBytes)+b] = 1'b1;
    t.wdata.push_back(d);
    t.wstrb.push_back(s);
    env.req[port].push(t);
    if (track) pm.access(port, a, user, 1);
    return t;
  endfunction

  function hyd_axi_txn rd_line(int port, addr_t a, bit [ReqUserWidth-1:0] user = 0,
                               int unsigned lines = 1, bit track = 1);
    hyd_axi_txn t;
    t = new();
    t.make_line(0, a, lines);
    t.user = user;
    t.id   = 3;
    env.req[port].push(t);
    if (track) for (int unsigned k = 0; k < lines; k++) pm.access(port, a + 64 * k, user, 0);
    return t;
  endfunction

  function hyd_axi_txn rd_bytes(int port, addr_t a, int unsigned size_log2,
                                bit [ReqUserWidth-1:0] user = 0, bit track = 1);
    hyd_axi_txn t;
    t = new();
    t.write = 0;
    t.addr = a;
    t.size = 3'(size_log2);
    t.burst = BurstIncr;
    t.len = 0;
    t.id = 4;
    t.user = user;
    env.req[port].push(t);
    if (track) pm.access(port, a, user, 0);
    return t;
  endfunction

  // Records the cycle of the next memory B that completes every write of the line
  function void watch_line_b(line_t l);
    watch_b_cycle[l] = -1;
    watch_pending[l] = 0;
  endfunction

  function line_t line_of(addr_t a);
    return a[AddrWidth-1:LineOffsetWidth];
  endfunction

  // The read found its line in the cache: no fill of it since its AR
  function bit was_hit(hyd_axi_txn t);
    return !t.fill_pending_at_ar && !env.dram.line_was_fetched(t.first_line(), t.t_ax);
  endfunction

  // Exact bytes of one beat's lanes
  function void expect_bytes(hyd_axi_txn r, line_data_t expected, string what);
    for (int unsigned i = 0; i < r.beats() && i < r.rdata_seen.size(); i++) begin
      int unsigned lo;
      int unsigned hi;
      addr_t a;
      r.beat_lanes(i, lo, hi);
      a = r.beat_addr(i);
      for (int unsigned b = lo; b <= hi; b++) begin
        byte unsigned want;
        want = expected[(a[5]*StrbWidth+b)*8+:8];
        if (r.rdata_seen[i][b*8+:8] != want) begin
          tb_error($sformatf(
                   "%s: byte %010h reads %02h, expected %02h",
                   what,
                   (a & ~addr_t'(31)) + b,
                   r.rdata_seen[i][b*8+:8],
                   want
                   ));
          return;
        end
      end
    end
  endfunction

  function line_data_t line_image(addr_t a);
    line_data_t d;
    bit [LineMaskWidth-1:0] ambiguous;
    void'(env.model.final_line(line_of(a), d, ambiguous));
    return d;
  endfunction

  // Dirty lines spread over every set of every slice, or packed into the top eight colors
  function void dirty_lines(int unsigned per_slice, bit packed_colors, int unsigned first_tag,
                            ref addr_t list[$]);
    int unsigned colors;
    int unsigned low_sets;
    int unsigned sets_used;
    colors = 1 << (set_bits(Cfg) - (PageOffsetWidth - set_lsb(Cfg)));
    low_sets = Cfg.SetsPerSlice / colors;
    sets_used = packed_colors ? 8 * low_sets : Cfg.SetsPerSlice;
    for (int unsigned i = 0; i < per_slice; i++) begin
      for (int unsigned s = 0; s < NumSlices; s++) begin
        int unsigned k;
        int unsigned set;
        k   = i % sets_used;
        set = packed_colors ? (Cfg.SetsPerSlice - sets_used + k) : k;
        list.push_back(addr_of(s, set, first_tag + i / sets_used));
      end
    end
  endfunction

  // Full-line writes of every address, spread over the ports, then a wait for every B
  task write_lines(ref addr_t list[$], input bit [ReqUserWidth-1:0] user = 0);
    int unsigned port;
    port = 0;
    foreach (list[i]) begin
      while (env.req[port].aw_q.size() > 16) env.wait_cycles(1);
      void'(wr_line(port, list[i], user));
      port = (port + 1) % NumReq;
    end
    env.wait_ports_idle();
  endtask

  // Random traffic with the partition tags given, kept away from windows
  function hyd_axi_txn tagged_random(bit is_write, bit [ReqUserWidth-1:0] users[$]);
    hyd_axi_txn t;
    t = random_txn(is_write);
    t.user = users[$urandom_range(users.size()-1, 0)];
    return t;
  endfunction

  task tagged_traffic(int unsigned cycles, int unsigned percent, bit [ReqUserWidth-1:0] users[$],
                      int unsigned write_percent = 50);
    repeat (cycles) begin
      env.wait_cycles(1);
      for (int p = 0; p < NumReq; p++) begin
        if (chance(percent)) begin
          bit is_write;
          is_write = chance(write_percent);
          if ((is_write ? env.req[p].aw_q.size() : env.req[p].ar_q.size()) < 4) begin
            env.req[p].push(tagged_random(is_write, users));
          end
        end
      end
    end
  endtask

  task clear_errors();
    wr(OffErrStatus, 32'h1f);
    wr(OffErrLogInfo, 32'h1);
    for (int n = 0; n < 5; n++) wr(OffErrCount + 4 * n, 0);
    wr(OffIrqStatus, 32'h1f07);
  endtask

  // The end of every test of this group: caps hold and the flush checks found nothing
  task finish_checks();
    quiesce();
    check_caps("end of test");
    if (flush_mismatches != 0)
      tb_error($sformatf("%0d bytes of memory differed at flush_done", flush_mismatches));
  endtask
endclass
