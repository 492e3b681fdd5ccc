// Classes of the requester port unit testbench
package port_tb_pkg;
  import hyd_pkg::*;

`ifdef PORT_TB_EDGE
  localparam hyd_cfg_t Cfg = HydEdgeCfg;
`else
  localparam hyd_cfg_t Cfg = HydArrayCfg;
`endif
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned SliceBits = $clog2(NumSlices);
  localparam int unsigned TestPort = 1;
  localparam int unsigned BusBytes = DataWidth / 8;
  localparam bit [AddrWidth-1:0] BusBytesWide = AddrWidth'(BusBytes);

  typedef bit [AddrWidth-1:0] addr_t;
  typedef bit [LineAddrWidth-1:0] line_t;
  typedef virtual port_if #(.NumSlices(NumSlices)) port_vif_t;

  // Addresses used by the test: 256 KiB, so bank bits 12 to 17 all toggle
  localparam addr_t RegionBase = 40'h08_4000_0000;
  localparam int unsigned RegionBytes = 256 * 1024;

  // Initial memory contents, a fixed function of the address
  function automatic byte unsigned init_byte(addr_t addr);
    bit [63:0] mixed;
    mixed = 64'(addr) * 64'h9E37_79B9_7F4A_7C15;
    return mixed[63:56] ^ mixed[29:22];
  endfunction

  // Bank fold, written from the specification's matrix
  function automatic line_t fold_line(line_t line, hyd_bankmap_t map);
    addr_t addr;
    bit [FoldWidth-1:0] fold;
    addr = {line, 6'b0};
    fold = '0;
    for (int k = 0; k < NumBankBits; k++) begin
      if (map.enable[k] && addr[map.position[k]]) fold ^= FoldMatrix[k];
    end
    addr[PageOffsetWidth-1:LineOffsetWidth] ^= fold;
    return addr[AddrWidth-1:LineOffsetWidth];
  endfunction

  // Attributes a line request must carry
  typedef struct packed {
    bit [PartIdWidth-1:0] part;
    bit stash;
    bit window_hit;
    bit [EventIdWidth-1:0] event_id;
    bit event_en;
  } attr_t;

  function automatic attr_t expect_attr(line_t line, bit write, bit [ReqUserWidth-1:0] user,
                                        hyd_reg_cfg_t cfg);
    attr_t attr;
    int hit_window;
    addr_t addr;
    hit_window = -1;
    addr = {line, 6'b0};
    for (int w = 0; w < NumWindows; w++) begin
      int size_log2;
      addr_t base;
      size_log2 = int'(cfg.window[w].size_log2);
      base = {cfg.window[w].base, 6'b0};
      if (hit_window < 0 && cfg.window[w].enable && ((addr >> size_log2) == (base >> size_log2)))
        hit_window = w;
    end
    attr.window_hit = (hit_window >= 0);
    attr.stash = attr.window_hit || user[UserStashBit];
    attr.event_id = attr.window_hit ? cfg.window[hit_window].event_id : '0;
    attr.event_en = write && attr.window_hit && !user[UserPartValidBit];
    if (attr.window_hit) attr.part = cfg.window[hit_window].part;
    else if (user[UserPartValidBit]) attr.part = user[PartIdWidth-1:0];
    else attr.part = cfg.default_part[TestPort];
    return attr;
  endfunction

  // Flat byte memory with the initial pattern underneath
  class flat_mem;
    byte unsigned bytes[addr_t];

    function byte unsigned read(addr_t addr);
      if (bytes.exists(addr)) return bytes[addr];
      return init_byte(addr);
    endfunction

    function void write(addr_t addr, byte unsigned value);
      bytes[addr] = value;
    endfunction
  endclass

  // One AXI burst with everything the checks need
  class port_burst;
    static int next_seq = 0;
    static bit single_id = 0;
    int seq;
    bit write;
    bit [ReqIdWidth-1:0] id;
    addr_t addr;
    bit [7:0] len;
    bit [2:0] size;
    bit [1:0] burst;
    bit [ReqUserWidth-1:0] user;

    // Per beat, from the AXI address formulas
    addr_t beat_addr[$];
    int lane_low[$];
    int lane_high[$];
    bit [DataWidth-1:0] wdata[$];
    bit [StrbWidth-1:0] wstrb[$];
    bit [DataWidth-1:0] rdata[$];
    bit rerr[$];

    // Read pieces: a new piece starts where the beat's line changes
    line_t piece_line[$];
    bit piece_crit[$];
    int piece_first_beat[$];
    bit piece_seen[$];

    // Write lines: merged bytes in beat order
    bit [LineMaskWidth-1:0] line_mask[line_t];
    bit [LineDataWidth-1:0] line_data[line_t];
    bit [LineMaskWidth-1:0] got_mask[line_t];
    bit line_seen[line_t];
    bit expect_err;

    line_t lines[$];
    int requests;
    int acks;
    int beats_done;
    bit addr_done;
    bit complete;
    longint addr_cycle;
    longint wlast_cycle;
    longint first_data_cycle;
    longint first_r_cycle;
    longint req_cycle;

    function new(bit write);
      this.write = write;
      seq = next_seq++;
      first_data_cycle = -1;
      first_r_cycle = -1;
      req_cycle = -1;
    endfunction

    function int beats();
      return int'(len) + 1;
    endfunction

    // Random legal burst inside the test region
    function void pick(bit allow_long);
      int choice;
      int bytes;
      addr_t aligned;
      addr_t page_end;
      choice = $urandom_range(99);
      if (choice < 60) burst = BurstIncr;
      else if (choice < 85) burst = BurstWrap;
      else burst = BurstFixed;
      size  = ($urandom_range(1) == 0) ? 3'd5 : 3'($urandom_range(4));
      bytes = 1 << size;
      addr  = RegionBase + addr_t'($urandom_range(RegionBytes - 1));
      case (burst)
        BurstWrap: begin
          len  = 8'((2 << $urandom_range(3)) - 1);
          addr = addr & ~(addr_t'(bytes) - 1);
        end
        BurstFixed: len = 8'($urandom_range(15));
        default: begin
          choice = $urandom_range(99);
          if (choice < 50 || !allow_long) len = 8'($urandom_range(3));
          else if (choice < 80) len = 8'($urandom_range(15, 4));
          else if (choice < 95) len = 8'($urandom_range(63, 16));
          else len = 8'($urandom_range(255, 64));
          aligned  = addr & ~(addr_t'(bytes) - 1);
          page_end = addr | addr_t'(12'hFFF);
          if (aligned + addr_t'(len) * addr_t'(bytes) > page_end)
            len = 8'((page_end - aligned) / addr_t'(bytes));
        end
      endcase
      if (single_id) id = 8'h5A;
      else id = ($urandom_range(9) < 8) ? 8'($urandom_range(3)) : 8'($urandom_range(255));
      user = 6'($urandom_range(63));
    endfunction

    // Beat addresses and lanes as the AXI specification defines them
    function void plan();
      int bytes;
      int count;
      addr_t aligned;
      addr_t container;
      addr_t boundary;
      bytes = 1 << size;
      count = beats();
      aligned = (addr / addr_t'(bytes)) * addr_t'(bytes);
      container = addr_t'(bytes * count);
      boundary = (addr / container) * container;
      beat_addr.delete();
      lane_low.delete();
      lane_high.delete();
      for (int i = 0; i < count; i++) begin
        addr_t beat;
        if (burst == BurstFixed || i == 0) begin
          beat = addr;
        end else begin
          beat = aligned + addr_t'(i * bytes);
          if (burst == BurstWrap && beat >= boundary + container) beat -= container;
        end
        beat_addr.push_back(beat);
        if (burst == BurstFixed || i == 0) begin
          lane_low.push_back(int'(addr - (addr / BusBytesWide) * BusBytesWide));
          lane_high.push_back(
              int'(aligned + (addr_t'(bytes) - 1) - (addr / BusBytesWide) * BusBytesWide));
        end else begin
          lane_low.push_back(int'(beat - (beat / BusBytesWide) * BusBytesWide));
          lane_high.push_back(int'(beat - (beat / BusBytesWide) * BusBytesWide) + bytes - 1);
        end
      end

      // Lines touched and read pieces
      lines.delete();
      piece_line.delete();
      piece_crit.delete();
      piece_first_beat.delete();
      piece_seen.delete();
      for (int i = 0; i < count; i++) begin
        line_t line;
        bit known;
        line  = beat_addr[i][AddrWidth-1:LineOffsetWidth];
        known = 0;
        foreach (lines[k]) if (lines[k] == line) known = 1;
        if (!known) lines.push_back(line);
        if (i == 0 || line != beat_addr[i-1][AddrWidth-1:LineOffsetWidth]) begin
          piece_line.push_back(line);
          piece_crit.push_back(beat_addr[i][LineOffsetWidth-1]);
          piece_first_beat.push_back(i);
          piece_seen.push_back(0);
        end
      end
    endfunction

    function bit touches(line_t line);
      foreach (lines[k]) if (lines[k] == line) return 1;
      return 0;
    endfunction

    function bit [StrbWidth-1:0] lane_mask(int beat);
      bit [StrbWidth-1:0] mask;
      mask = '0;
      for (int lane = lane_low[beat]; lane <= lane_high[beat]; lane++) mask[lane] = 1;
      return mask;
    endfunction

    // Write data, the reference memory update and the expected lines
    function void make_write(flat_mem ref_mem);
      foreach (beat_addr[i]) begin
        bit [DataWidth-1:0] data;
        bit [StrbWidth-1:0] strb;
        addr_t bus_base;
        line_t line;
        for (int w = 0; w < DataWidth / 32; w++) data[w*32+:32] = $urandom;
        strb = lane_mask(i);
        if ($urandom_range(9) < 3) strb &= StrbWidth'({$urandom, $urandom});
        wdata.push_back(data);
        wstrb.push_back(strb);
        bus_base = (beat_addr[i] / BusBytesWide) * BusBytesWide;
        line = beat_addr[i][AddrWidth-1:LineOffsetWidth];
        if (!line_mask.exists(line)) begin
          line_mask[line] = '0;
          line_data[line] = '0;
          got_mask[line]  = '0;
        end
        for (int lane = 0; lane < BusBytes; lane++) begin
          if (strb[lane]) begin
            addr_t byte_addr;
            int offset;
            byte_addr = bus_base + addr_t'(lane);
            offset = int'(byte_addr[LineOffsetWidth-1:0]);
            line_mask[line][offset] = 1;
            line_data[line][offset*8+:8] = data[lane*8+:8];
            ref_mem.write(byte_addr, data[lane*8+:8]);
          end
        end
      end
    endfunction

    // Expected read data from the reference memory
    function void make_read(flat_mem ref_mem);
      foreach (beat_addr[i]) begin
        bit [DataWidth-1:0] data;
        addr_t bus_base;
        data = '0;
        bus_base = (beat_addr[i] / BusBytesWide) * BusBytesWide;
        for (int lane = lane_low[i]; lane <= lane_high[i]; lane++)
        data[lane*8+:8] = ref_mem.read(bus_base + addr_t'(lane));
        rdata.push_back(data);
      end
    endfunction

    function string describe();
      return $sformatf(
          "#%0d %s id=%0h addr=%0h len=%0d size=%0d burst=%0d user=%0h",
          seq,
          write ? "W" : "R",
          id,
          addr,
          len,
          size,
          burst,
          user
      );
    endfunction
  endclass

  // Slices behind the port: request buffers with credits, a flat memory, random delays
  class slice_model;
    typedef struct {
      hyd_line_req_t req;
      line_t real_line;
      port_burst owner;
      longint due;
      bit [LineDataWidth-1:0] data;
      bit err;
    } slice_req_t;

    port_vif_t vif;
    flat_mem mem;
    hyd_reg_cfg_t cfg;
    slice_req_t buffer[NumSlices][BanksPerSlice][NumReqKinds][$];
    slice_req_t reads[$];
    slice_req_t acks[NumSlices][$];
    int extra_delay[line_t];
    bit frozen[NumSlices][BanksPerSlice][NumReqKinds];

    // Reads at the slices by tag, to check same-ID order on one line
    typedef struct {
      line_t real_line;
      port_burst owner;
    } open_read_t;
    open_read_t open_reads[int];
    int parked_seen;
    bit poison_on;
    int poison_pick;

    // Delay settings
    int accept_min, accept_max;
    int read_min, read_max;
    int ack_min, ack_max;
    int miss_percent;
    int gap_percent;

    int errors;
    int read_requests, write_requests;

    function new(port_vif_t vif, flat_mem mem);
      this.vif = vif;
      this.mem = mem;
      set_fast();
    endfunction

    function void set_fast();
      accept_min = 0;
      accept_max = 2;
      read_min = 2;
      read_max = 6;
      ack_min = 1;
      ack_max = 3;
      miss_percent = 0;
      gap_percent = 0;
    endfunction

    function void set_random();
      accept_min = 0;
      accept_max = 12;
      read_min = 2;
      read_max = 30;
      ack_min = 1;
      ack_max = 20;
      miss_percent = 8;
      gap_percent = 15;
    endfunction

    // Latencies of the real path: credit after one cycle, beat 0 seven cycles after the request
    function void set_contract();
      accept_min = 0;
      accept_max = 0;
      read_min = 6;
      read_max = 6;
      ack_min = 4;
      ack_max = 4;
      miss_percent = 0;
      gap_percent = 0;
    endfunction

    function bit poisoned(line_t line);
      bit [63:0] mixed;
      if (!poison_on) return 0;
      mixed = 64'(line) * 64'hC2B2_AE3D_27D4_EB4F;
      return (mixed[40:35] == 6'(poison_pick));
    endfunction

    function void reset();
      foreach (buffer[s, b, k]) buffer[s][b][k].delete();
      open_reads.delete();
      reads.delete();
      foreach (acks[s]) acks[s].delete();
    endfunction

    function bit empty();
      foreach (buffer[s, b, k]) if (buffer[s][b][k].size() != 0) return 0;
      foreach (acks[s]) if (acks[s].size() != 0) return 0;
      return reads.size() == 0;
    endfunction

    function int pick(int low, int high);
      return $urandom_range(high, low);
    endfunction

    // A line request seen at a clock edge
    function void take(hyd_line_req_t req, port_burst owner, longint now);
      slice_req_t entry;
      int slice;
      int bank;
      int kind;
      slice = int'(req.line[SliceBits-1:0]);
      bank  = int'(req.line[SliceBits]);
      kind  = req.write ? KindWrite : KindRead;
      if (buffer[slice][bank][kind].size() >= Cfg.ReqBufDepth) begin
        $error("slice %0d bank %0d: %s request without a credit", slice, bank,
               req.write ? "write" : "read");
        errors++;
      end
      entry.req = req;
      entry.real_line = fold_line(req.line, cfg.bankmap);
      entry.owner = owner;
      entry.due = now + longint'(pick(accept_min, accept_max));
      buffer[slice][bank][kind].push_back(entry);

      // A read of one ARID and line reaches the slice only after the line of
      // every older read of that ARID and line, pieces of its own burst aside
      if (!req.write && owner != null) begin
        foreach (open_reads[tag]) begin
          if (open_reads[tag].owner != null && open_reads[tag].owner != owner &&
              open_reads[tag].owner.id == owner.id &&
              open_reads[tag].real_line == entry.real_line) begin
            $error("read %s of line %0h sent before the line of %s", owner.describe(),
                   entry.real_line, open_reads[tag].owner.describe());
            errors++;
          end
        end
        if (open_reads.exists(int'(req.tag))) begin
          $error("read tag %0d sent while still open", req.tag);
          errors++;
        end
        open_reads[int'(req.tag)] = '{real_line: entry.real_line, owner: owner};
      end
      if (req.write) write_requests++;
      else read_requests++;
    endfunction

    // Inputs of the port for the coming cycle
    function void drive(longint now);
      logic [NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] credit;
      logic rd_valid;
      hyd_rd_line_t line;
      logic [NumSlices-1:0] ack_valid;
      hyd_wr_ack_t [NumSlices-1:0] ack;
      credit = '0;
      rd_valid = 0;
      line = '0;
      ack_valid = '0;
      ack = '0;

      // The tag pipeline takes one due entry per bank, of either kind, in any order
      foreach (buffer[s, b]) begin
        int due[$];
        int due_kind[$];
        for (int k = 0; k < NumReqKinds; k++)
        for (int i = 0; i < buffer[s][b][k].size(); i++)
        if (buffer[s][b][k][i].due <= now && !frozen[s][b][k]) begin
          due.push_back(i);
          due_kind.push_back(k);
        end
        if (due.size() != 0) begin
          int pick_idx;
          int pick_kind;
          int choice;
          slice_req_t entry;
          choice = $urandom_range(due.size() - 1);
          pick_idx = due[choice];
          pick_kind = due_kind[choice];
          entry = buffer[s][b][pick_kind][pick_idx];
          buffer[s][b][pick_kind].delete(pick_idx);
          credit[s][b][pick_kind] = 1;
          entry.err = poisoned(entry.real_line);
          if (entry.req.write) begin
            for (int offset = 0; offset < LineBytes; offset++)
            if (entry.req.mask[offset])
              mem.write({entry.real_line, 6'(offset)}, entry.req.data[offset*8+:8]);
            entry.due = now + longint'(pick(ack_min, ack_max));
            acks[s].push_back(entry);
          end else begin
            for (int offset = 0; offset < LineBytes; offset++)
            entry.data[offset*8+:8] = mem.read({entry.real_line, 6'(offset)});
            entry.due = now + longint'(pick(read_min, read_max));
            if ($urandom_range(99) < miss_percent) entry.due += longint'(pick(40, 120));
            if (extra_delay.exists(entry.real_line))
              entry.due += longint'(extra_delay[entry.real_line]);
            reads.push_back(entry);
          end
        end
      end

      // One whole line per cycle
      if ($urandom_range(99) >= gap_percent) begin
        int due[$];
        foreach (reads[i]) if (reads[i].due <= now) due.push_back(i);
        if (due.size() != 0) begin
          int pick_idx;
          slice_req_t entry;
          pick_idx = due[$urandom_range(due.size()-1)];
          entry = reads[pick_idx];
          reads.delete(pick_idx);
          rd_valid  = 1;
          line.tag  = entry.req.tag;
          line.err  = {BeatsPerLine{entry.err}};
          line.data = entry.data;
          open_reads.delete(int'(entry.req.tag));
          if (entry.owner != null && entry.owner.first_data_cycle < 0)
            entry.owner.first_data_cycle = now + 1;
        end
      end

      // One acknowledge per slice lane
      foreach (acks[s]) begin
        int due[$];
        for (int i = 0; i < acks[s].size(); i++) if (acks[s][i].due <= now) due.push_back(i);
        if (due.size() != 0) begin
          int pick_idx;
          slice_req_t entry;
          pick_idx = due[$urandom_range(due.size()-1)];
          entry = acks[s][pick_idx];
          acks[s].delete(pick_idx);
          ack_valid[s] = 1;
          ack[s].tag   = entry.req.tag;
          ack[s].err   = entry.err;
          if (entry.owner != null) entry.owner.acks++;
        end
      end

      vif.credit = credit;
      vif.rd_line_valid = rd_valid;
      vif.rd_line = line;
      vif.ack_valid = ack_valid;
      vif.ack = ack;
    endfunction
  endclass

  // AXI master, scoreboard and the test phases
  class port_env;
    port_vif_t vif;
    flat_mem ref_mem;
    slice_model slices;
    hyd_reg_cfg_t cfg;

    longint cycle;
    int errors;
    int checked_r_beats, checked_b, checked_line_reqs;

    // Master queues
    port_burst ar_queue[$];
    port_burst aw_queue[$];
    port_burst w_queue[$];
    int w_beat;
    bit ar_active, aw_active, w_active;
    int aw_accepted, w_bursts_started;

    // Outstanding bursts
    port_burst reads_open[$];
    port_burst writes_open[$];
    port_burst r_queue[bit [ReqIdWidth-1:0]][$];
    port_burst b_queue[bit [ReqIdWidth-1:0]][$];
    int accepted_open;

    // R interleave tracking
    bit last_r_valid;
    bit [ReqIdWidth-1:0] last_r_id;

    // ARIDs of the line pieces in the order they start on R
    bit log_pieces;
    bit [ReqIdWidth-1:0] piece_log[$];

    // Reorder-buffer occupancy as the testbench counts it
    int read_pieces_open;
    int read_pieces_peak;
    int read_pieces_claimed;

    // Knobs
    int r_ready_percent, b_ready_percent;
    int ar_percent, aw_percent, w_percent;
    int accept_low_percent;
    int max_reads, max_writes;
    bit allow_long;
    bit generating;
    bit accept_now;
    int reads_done, writes_done;

    // Directed timing checks
    longint expect_line_req_cycle;
    longint worst_window_b;
    bit timing_check_on;

    function new(port_vif_t vif);
      this.vif = vif;
      ref_mem = new();
      slices = new(vif, new_mem());
      r_ready_percent = 100;
      b_ready_percent = 100;
      ar_percent = 50;
      aw_percent = 50;
      w_percent = 90;
      accept_low_percent = 0;
      max_reads = 16;
      max_writes = 12;
      allow_long = 1;
      accept_now = 1;
      expect_line_req_cycle = -1;
    endfunction

    static function flat_mem new_mem();
      flat_mem mem;
      mem = new();
      return mem;
    endfunction

    function void fail(string msg);
      $error("cycle %0d: %s", cycle, msg);
      errors++;
    endfunction

    // Configuration: bank map, windows over part of the region, default partitions
    function void configure();
      cfg = '0;
      for (int k = 0; k < NumBankBits; k++) begin
        cfg.bankmap.enable[k] = ($urandom_range(3) != 0);
        cfg.bankmap.position[k] = ($urandom_range(3) != 0) ? 6'($urandom_range(17, 12)) :
            6'($urandom_range(39, 12));
      end
      for (int w = 0; w < NumWindows; w++) begin
        int size_log2;
        addr_t base;
        size_log2 = $urandom_range(14, 6);
        base = RegionBase + addr_t'($urandom_range(RegionBytes - 1));
        base = base & ~((addr_t'(1) << size_log2) - 1);
        cfg.window[w].enable = ($urandom_range(2) == 0);
        cfg.window[w].base = base[AddrWidth-1:LineOffsetWidth];
        cfg.window[w].size_log2 = 5'(size_log2);
        cfg.window[w].part = 4'($urandom_range(15));
        cfg.window[w].event_id = 5'($urandom_range(31));
      end
      for (int p = 0; p < MaxReqPorts; p++) cfg.default_part[p] = 4'($urandom_range(15));
      slices.cfg = cfg;
      slices.poison_pick = $urandom_range(63);
      vif.reg_cfg = cfg;
    endfunction

    // Lines reserved so that expectations stay exact
    function bit conflicts(port_burst burst);
      foreach (writes_open[i])
      foreach (burst.lines[k]) if (writes_open[i].touches(burst.lines[k])) return 1;
      if (burst.write)
        foreach (reads_open[i])
        foreach (burst.lines[k]) if (reads_open[i].touches(burst.lines[k])) return 1;
      return 0;
    endfunction

    function port_burst make_burst(bit write);
      port_burst burst;
      for (int attempt = 0; attempt < 8; attempt++) begin
        burst = new(write);
        burst.pick(allow_long);
        burst.plan();
        if (!conflicts(burst)) begin
          add_burst(burst);
          return burst;
        end
      end
      return null;
    endfunction

    function void add_burst(port_burst burst);
      if (burst.write) begin
        burst.make_write(ref_mem);
        foreach (burst.line_mask[line]) if (slices.poisoned(line)) burst.expect_err = 1;
        writes_open.push_back(burst);
        aw_queue.push_back(burst);
        w_queue.push_back(burst);
      end else begin
        burst.make_read(ref_mem);
        foreach (burst.beat_addr[i])
        burst.rerr.push_back(slices.poisoned(burst.beat_addr[i][AddrWidth-1:LineOffsetWidth]));
        reads_open.push_back(burst);
        ar_queue.push_back(burst);
      end
    endfunction

    function void close(port_burst burst);
      if (burst.write) begin
        foreach (writes_open[i])
        if (writes_open[i] == burst) begin
          writes_open.delete(i);
          break;
        end
        writes_done++;
      end else begin
        foreach (reads_open[i])
        if (reads_open[i] == burst) begin
          reads_open.delete(i);
          break;
        end
        reads_done++;
      end
    endfunction

    // Matching of a line request to the burst that asked for it
    function port_burst match_read(line_t line, bit crit, attr_t got);
      foreach (reads_open[i]) begin
        port_burst burst;
        burst = reads_open[i];
        if (!burst.addr_done) continue;
        foreach (burst.piece_line[p]) begin
          if (!burst.piece_seen[p] && burst.piece_line[p] == line && burst.piece_crit[p] == crit &&
              expect_attr(
                  line, 0, burst.user, cfg
              ) == got) begin
            burst.piece_seen[p] = 1;
            return burst;
          end
        end
      end
      return null;
    endfunction

    function port_burst match_write(line_t line, hyd_line_req_t req, attr_t got);
      foreach (writes_open[i]) begin
        port_burst burst;
        burst = writes_open[i];
        if (!burst.addr_done || !burst.line_mask.exists(line)) continue;
        if (expect_attr(line, 1, burst.user, cfg) != got) continue;
        if ((req.mask & ~burst.line_mask[line]) != '0) continue;
        if ((req.mask & burst.got_mask[line]) != '0) continue;
        for (int offset = 0; offset < LineBytes; offset++)
        if (req.mask[offset] && req.data[offset*8+:8] != burst.line_data[line][offset*8+:8])
          return null;
        burst.got_mask[line] |= req.mask;
        burst.line_seen[line] = 1;
        burst.requests++;
        return burst;
      end
      return null;
    endfunction

    // Everything seen at one rising edge
    function void sample ();
      hyd_req_axi_req_t req;
      hyd_req_axi_rsp_t rsp;
      req = vif.axi_req;
      rsp = vif.axi_rsp;

      // The port holds accepted work until its last response
      if (accepted_open > 0 && vif.idle)
        fail($sformatf("idle_o high with %0d accepted bursts open", accepted_open));
      if (!accept_now && (rsp.ar_ready || rsp.aw_ready))
        fail("AWREADY or ARREADY while accept_i is low");

      // Line request
      if (vif.line_req_valid) begin
        hyd_line_req_t line_req;
        line_t line;
        attr_t got;
        port_burst owner;
        line_req = vif.line_req;
        line = fold_line(line_req.line, cfg.bankmap);
        got.part = line_req.part;
        got.stash = line_req.stash;
        got.window_hit = line_req.window_hit;
        got.event_id = line_req.event_id;
        got.event_en = line_req.event_en;
        checked_line_reqs++;
        if (line_req.port != PortIdWidth'(TestPort)) fail("line request with the wrong port");
        if (expect_line_req_cycle >= 0) begin
          if (cycle != expect_line_req_cycle)
            fail($sformatf(
                 "first line request in cycle %0d, expected %0d", cycle, expect_line_req_cycle));
          expect_line_req_cycle = -1;
        end
        if (line_req.write) owner = match_write(line, line_req, got);
        else begin
          owner = match_read(line, line_req.crit_beat, got);
          read_pieces_open++;
          if (read_pieces_open > read_pieces_peak) read_pieces_peak = read_pieces_open;
          // Beats waiting in the four-deep R queue have already left their entries
          if (read_pieces_open > Cfg.RobEntries + 4)
            fail($sformatf("%0d read pieces open, more than the reorder buffer", read_pieces_open));
        end
        if (owner != null && owner.req_cycle < 0) owner.req_cycle = cycle;
        if (owner == null)
          fail($sformatf(
               "stray request (write %0d): line %0h crit %0d part %0d stash %0d win %0d ev %0d/%0d",
               line_req.write,
               line,
               line_req.crit_beat,
               got.part,
               got.stash,
               got.window_hit,
               got.event_id,
               got.event_en
               ));
        slices.take(line_req, owner, cycle);
      end

      // AR and AW
      if (req.ar_valid && rsp.ar_ready) begin
        port_burst burst;
        burst = ar_queue.pop_front();
        // An AR is taken only with an entry free of every earlier AR's pieces.
        // Up to five pieces sit in the R queue and its RAM read, out of their entries.
        if (read_pieces_claimed >= Cfg.RobEntries + 5)
          fail($sformatf("AR taken with %0d read pieces open", read_pieces_claimed));
        read_pieces_claimed += burst.piece_line.size();
        burst.addr_done  = 1;
        burst.addr_cycle = cycle;
        r_queue[burst.id].push_back(burst);
        ar_active = 0;
        accepted_open++;
        if (timing_check_on) expect_line_req_cycle = cycle + 2;
      end
      if (req.aw_valid && rsp.aw_ready) begin
        port_burst burst;
        burst = aw_queue.pop_front();
        burst.addr_done = 1;
        burst.addr_cycle = cycle;
        b_queue[burst.id].push_back(burst);
        aw_active = 0;
        aw_accepted++;
        accepted_open++;
      end

      // W
      if (req.w_valid && rsp.w_ready) begin
        if (w_beat == 0) begin
          w_bursts_started++;
          if (w_bursts_started > aw_accepted) fail("W beat taken before its AW");
        end
        w_beat++;
        if (w_beat == w_queue[0].beats()) begin
          w_queue[0].wlast_cycle = cycle;
          void'(w_queue.pop_front());
          w_beat = 0;
        end
        w_active = 0;
      end

      // R
      if (rsp.r_valid && req.r_ready) check_r(rsp.r);

      // B
      if (rsp.b_valid && req.b_ready) check_b(rsp.b);
    endfunction

    function void check_r(hyd_req_r_t r);
      port_burst burst;
      int beat;
      bit [StrbWidth-1:0] lanes;
      checked_r_beats++;
      if (r_queue[r.id].size() == 0) begin
        fail($sformatf("R beat for ID %0h with no read open", r.id));
        return;
      end
      burst = r_queue[r.id][0];
      beat  = burst.beats_done;
      if (burst.first_r_cycle < 0) burst.first_r_cycle = cycle;

      // Another ID may cut in only where the open burst moves to a new piece
      if (last_r_valid && last_r_id != r.id && r_queue[last_r_id].size() != 0) begin
        port_burst open;
        open = r_queue[last_r_id][0];
        if (open.beats_done != 0 &&
            open.beat_addr[open.beats_done][AddrWidth-1:LineOffsetWidth] ==
            open.beat_addr[open.beats_done-1][AddrWidth-1:LineOffsetWidth])
          fail($sformatf("R of ID %0h cut into a line of ID %0h", r.id, last_r_id));
      end
      last_r_valid = 1;
      last_r_id = r.id;

      if (log_pieces && (beat == 0 ||
          burst.beat_addr[beat][AddrWidth-1:LineOffsetWidth] !=
          burst.beat_addr[beat-1][AddrWidth-1:LineOffsetWidth]))
        piece_log.push_back(r.id);

      lanes = burst.lane_mask(beat);
      for (int lane = 0; lane < BusBytes; lane++)
      if (lanes[lane] && r.data[lane*8+:8] !== burst.rdata[beat][lane*8+:8]) begin
        fail($sformatf(
             "%s beat %0d lane %0d: data %0h, expected %0h",
             burst.describe(),
             beat,
             lane,
             r.data[lane*8+:8],
             burst.rdata[beat][lane*8+:8]
             ));
        break;
      end
      if (r.resp != (burst.rerr[beat] ? RespSlverr : RespOkay))
        fail($sformatf("%s beat %0d: RRESP %0d", burst.describe(), beat, r.resp));
      if (r.last != (beat == burst.beats() - 1))
        fail($sformatf("%s beat %0d: RLAST %0d", burst.describe(), beat, r.last));

      // Piece closed on R
      if (beat == burst.beats() - 1 ||
          burst.beat_addr[beat+1][AddrWidth-1:LineOffsetWidth] !=
          burst.beat_addr[beat][AddrWidth-1:LineOffsetWidth]) begin
        read_pieces_open--;
        read_pieces_claimed--;
      end

      burst.beats_done++;
      if (burst.beats_done == burst.beats()) begin
        foreach (burst.piece_seen[p])
        if (!burst.piece_seen[p])
          fail($sformatf("%s: no line request for piece %0d", burst.describe(), p));
        void'(r_queue[r.id].pop_front());
        burst.complete = 1;
        accepted_open--;
        close(burst);
      end
    endfunction

    function void check_b(hyd_req_b_t b);
      port_burst burst;
      checked_b++;
      if (b_queue[b.id].size() == 0) begin
        fail($sformatf("B for ID %0h with no write open", b.id));
        return;
      end
      burst = b_queue[b.id].pop_front();
      foreach (burst.line_mask[line]) begin
        if (!burst.line_seen.exists(line))
          fail($sformatf("%s: B before line %0h was sent", burst.describe(), line));
        else if (burst.got_mask[line] != burst.line_mask[line])
          fail($sformatf(
               "%s: line %0h bytes %0h sent, expected %0h",
               burst.describe(),
               line,
               burst.got_mask[line],
               burst.line_mask[line]
               ));
      end
      if (burst.acks != burst.requests)
        fail($sformatf(
             "%s: B after %0d of %0d acknowledges", burst.describe(), burst.acks, burst.requests));
      if (b.resp != (burst.expect_err ? RespSlverr : RespOkay))
        fail($sformatf("%s: BRESP %0d", burst.describe(), b.resp));
      burst.complete = 1;
      accepted_open--;
      close(burst);
    endfunction

    // Everything driven after a falling edge
    function void drive();
      hyd_req_axi_req_t req;
      req = vif.axi_req;

      // New traffic
      if (generating) begin
        if (reads_open.size() < max_reads && $urandom_range(99) < 30) void'(make_burst(0));
        if (writes_open.size() < max_writes && $urandom_range(99) < 30) void'(make_burst(1));
      end

      // AR: once valid, held with its payload until taken
      if (!ar_active && ar_queue.size() != 0 && $urandom_range(99) < ar_percent) begin
        port_burst burst;
        burst = ar_queue[0];
        ar_active = 1;
        req.ar = '0;
        req.ar.id = burst.id;
        req.ar.addr = burst.addr;
        req.ar.len = burst.len;
        req.ar.size = burst.size;
        req.ar.burst = burst.burst;
        req.ar.user = burst.user;
        req.ar.lock = 1'($urandom_range(1));
        req.ar.cache = 4'($urandom_range(15));
        req.ar.prot = 3'($urandom_range(7));
        req.ar.qos = 4'($urandom_range(15));
        req.ar.region = 4'($urandom_range(15));
      end
      req.ar_valid = ar_active;

      if (!aw_active && aw_queue.size() != 0 && $urandom_range(99) < aw_percent) begin
        port_burst burst;
        burst = aw_queue[0];
        aw_active = 1;
        req.aw = '0;
        req.aw.id = burst.id;
        req.aw.addr = burst.addr;
        req.aw.len = burst.len;
        req.aw.size = burst.size;
        req.aw.burst = burst.burst;
        req.aw.user = burst.user;
        req.aw.lock = 1'($urandom_range(1));
        req.aw.cache = 4'($urandom_range(15));
      end
      req.aw_valid = aw_active;

      // W may run ahead of AW
      if (!w_active && w_queue.size() != 0 && $urandom_range(99) < w_percent) begin
        port_burst burst;
        burst = w_queue[0];
        w_active = 1;
        req.w.data = burst.wdata[w_beat];
        req.w.strb = burst.wstrb[w_beat];
        req.w.last = (w_beat == burst.beats() - 1);
      end
      req.w_valid = w_active;

      req.r_ready = ($urandom_range(99) < r_ready_percent);
      req.b_ready = ($urandom_range(99) < b_ready_percent);
      vif.axi_req = req;

      accept_now  = !($urandom_range(99) < accept_low_percent);
      vif.accept  = accept_now;

      slices.drive(cycle);
    endfunction

    function bit quiet();
      return ar_queue.size() == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
          reads_open.size() == 0 && writes_open.size() == 0 && slices.empty();
    endfunction

    task step();
      @(posedge vif.clk_i);
      cycle++;
      if (vif.rst_ni) sample ();
      @(negedge vif.clk_i);
      if (vif.rst_ni) drive();
    endtask

    task run_cycles(int count);
      repeat (count) step();
    endtask

    task drain(int limit);
      int waited;
      generating = 0;
      waited = 0;
      while (!quiet() && waited < limit) begin
        step();
        waited++;
      end
      if (!quiet())
        fail($sformatf(
             "traffic did not drain: %0d reads, %0d writes open, %0d ARs, %0d AWs queued",
             reads_open.size(),
             writes_open.size(),
             ar_queue.size(),
             aw_queue.size()
             ));
      run_cycles(3);
      if (!vif.idle) fail("idle_o low after the traffic drained");
    endtask

    // Reset under traffic: forget what the port held, keep what reached the slices
    task reset_port(int low_cycles, bit access_first);
      @(negedge vif.clk_i);
      vif.rst_ni = 0;
      foreach (writes_open[i])
        foreach (writes_open[i].line_mask[line])
          for (int offset = 0; offset < LineBytes; offset++)
            ref_mem.write({line, 6'(offset)}, slices.mem.read({line, 6'(offset)}));
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      reads_open.delete();
      writes_open.delete();
      r_queue.delete();
      b_queue.delete();
      ar_active = 0;
      aw_active = 0;
      w_active = 0;
      w_beat = 0;
      aw_accepted = 0;
      w_bursts_started = 0;
      accepted_open = 0;
      read_pieces_open = 0;
      read_pieces_claimed = 0;
      last_r_valid = 0;
      slices.reset();
      idle_inputs();
      repeat (low_cycles) @(negedge vif.clk_i);
      if (access_first) begin
        // A read waits at the port in the first cycle after reset
        port_burst burst;
        burst = make_burst(0);
        if (burst != null) begin
          hyd_req_axi_req_t req;
          req = vif.axi_req;
          req.ar = '0;
          req.ar.id = burst.id;
          req.ar.addr = burst.addr;
          req.ar.len = burst.len;
          req.ar.size = burst.size;
          req.ar.burst = burst.burst;
          req.ar.user = burst.user;
          req.ar_valid = 1;
          ar_active = 1;
          vif.axi_req = req;
        end
      end
      vif.rst_ni = 1;
    endtask

    function void idle_inputs();
      hyd_req_axi_req_t req;
      req = '0;
      req.r_ready = 1;
      req.b_ready = 1;
      vif.axi_req = req;
      vif.accept = 1;
      vif.credit = '0;
      vif.rd_line_valid = 0;
      vif.rd_line = '0;
      vif.ack_valid = '0;
      vif.ack = '0;
    endfunction

    // Idle read: line request two cycles after AR, R one cycle after the first beat
    task check_read_timing(int count);
      for (int n = 0; n < count; n++) begin
        port_burst burst;
        burst = null;
        while (burst == null) begin
          burst = new(0);
          burst.pick(0);
          burst.plan();
          if (conflicts(burst)) burst = null;
        end
        add_burst(burst);
        timing_check_on = 1;
        while (!burst.complete) step();
        timing_check_on = 0;
        if (expect_line_req_cycle >= 0) fail("no line request after an idle AR");
        if (burst.first_r_cycle != burst.first_data_cycle + 1)
          fail($sformatf(
               "%s: first beat in cycle %0d, R in cycle %0d",
               burst.describe(),
               burst.first_data_cycle,
               burst.first_r_cycle
               ));
        run_cycles(4);
      end
    endtask

    // A window write alone gets B within 12 cycles of WLAST
    task check_window_write(int count);
      for (int n = 0; n < count; n++) begin
        port_burst burst;
        int window;
        longint b_cycle;
        window = -1;
        for (int w = 0; w < NumWindows; w++) if (window < 0 && cfg.window[w].enable) window = w;
        if (window < 0) return;
        burst = new(1);
        burst.burst = BurstIncr;
        burst.size = 3'd5;
        burst.len = 8'($urandom_range(1));
        burst.addr = {cfg.window[window].base, 6'b0} + addr_t'($urandom_range(1) * 32);
        burst.id = 8'($urandom_range(255));
        burst.user = 6'($urandom_range(63)) & ~6'(1 << UserPartValidBit);
        burst.plan();
        if (conflicts(burst)) continue;
        add_burst(burst);
        b_cycle = -1;
        while (!burst.complete) begin
          step();
          if (burst.complete) b_cycle = cycle;
        end
        if (b_cycle - burst.wlast_cycle > worst_window_b)
          worst_window_b = b_cycle - burst.wlast_cycle;
        if (b_cycle - burst.wlast_cycle > 12)
          fail($sformatf("window write B %0d cycles after WLAST", b_cycle - burst.wlast_cycle));
        run_cycles(4);
      end
    endtask

    // A hit with another ID passes a burst whose second line misses
    task check_hit_passes_miss();
      port_burst slow, fast;
      longint slow_second_data;
      slow = new(0);
      slow.burst = BurstIncr;
      slow.size = 3'd5;
      slow.len = 8'd3;
      slow.addr = RegionBase + addr_t'(32'h2_0000);
      slow.id = 8'h11;
      slow.user = '0;
      slow.plan();
      fast = new(0);
      fast.burst = BurstIncr;
      fast.size = 3'd5;
      fast.len = 8'd1;
      fast.addr = RegionBase + addr_t'(32'h2_1000);
      fast.id = 8'h22;
      fast.user = '0;
      fast.plan();
      if (conflicts(slow) || conflicts(fast)) return;
      slices.extra_delay[slow.beat_addr[2][AddrWidth-1:LineOffsetWidth]] = 60;
      add_burst(slow);
      run_cycles(3);
      add_burst(fast);
      while (!slow.complete) step();
      slices.extra_delay.delete();
      if (!fast.complete || fast.first_r_cycle < 0 || fast.first_r_cycle > slow.addr_cycle + 30)
        fail($sformatf(
             "hit of ID 22 waited behind the miss of ID 11 (R in cycle %0d, AR in %0d)",
             fast.first_r_cycle,
             slow.addr_cycle
             ));
      if (fast.first_r_cycle != fast.first_data_cycle + 1)
        fail($sformatf(
             "hit of ID 22: first beat in cycle %0d, R in cycle %0d",
             fast.first_data_cycle,
             fast.first_r_cycle
             ));
      run_cycles(4);
    endtask

    // Single-line burst whose hashed line goes to (or avoids) one slice and bank
    function port_burst make_targeted(bit write, int slice, int bank, bit hit);
      for (int attempt = 0; attempt < 200; attempt++) begin
        port_burst burst;
        line_t hashed;
        bit lands;
        burst = new(write);
        burst.burst = BurstIncr;
        burst.size = 3'd5;
        burst.len = 8'd1;
        burst.addr = (RegionBase + addr_t'($urandom_range(RegionBytes - 1))) & ~addr_t'(63);
        burst.id = 8'($urandom_range(255));
        burst.user = 6'($urandom_range(63));
        burst.plan();
        hashed = fold_line(burst.lines[0], cfg.bankmap);
        lands  = (int'(hashed[SliceBits-1:0]) == slice) && (int'(hashed[SliceBits]) == bank);
        if (lands == hit && !conflicts(burst)) begin
          add_burst(burst);
          return burst;
        end
      end
      return null;
    endfunction

    // Reads stuck on one full buffer must not hold up writes to other buffers
    task check_source_independence();
      port_burst writes[$];
      int waited;
      bit all_done;
      slices.frozen[0][0][KindRead]  = 1;
      slices.frozen[0][0][KindWrite] = 1;
      for (int n = 0; n < Cfg.ReqBufDepth + 2; n++) void'(make_targeted(0, 0, 0, 1));
      run_cycles(30);
      for (int n = 0; n < 8; n++) begin
        port_burst burst;
        burst = make_targeted(1, 0, 0, 0);
        if (burst != null) writes.push_back(burst);
      end
      waited   = 0;
      all_done = 0;
      while (!all_done && waited < 300) begin
        step();
        waited++;
        all_done = 1;
        foreach (writes[i]) if (!writes[i].complete) all_done = 0;
      end
      if (!all_done) fail("writes to free buffers waited behind reads to a full one");
      slices.frozen[0][0][KindRead]  = 0;
      slices.frozen[0][0][KindWrite] = 0;
    endtask

    // One kind waiting for credits in a bank never holds up the other kind there
    task check_kind_independence(int frozen_kind);
      port_burst others[$];
      int waited;
      bit all_done;
      slices.frozen[0][0][frozen_kind] = 1;
      for (int n = 0; n < Cfg.ReqBufDepth + 2; n++)
        void'(make_targeted(frozen_kind == KindWrite, 0, 0, 1));
      run_cycles(30);
      for (int n = 0; n < 6; n++) begin
        port_burst burst;
        burst = make_targeted(frozen_kind == KindRead, 0, 0, 1);
        if (burst != null) others.push_back(burst);
      end
      waited   = 0;
      all_done = 0;
      while (!all_done && waited < 300) begin
        step();
        waited++;
        all_done = 1;
        foreach (others[i]) if (!others[i].complete) all_done = 0;
      end
      if (!all_done)
        fail($sformatf(
             "%s to bank 0 of slice 0 waited behind %s without credits",
             frozen_kind == KindRead ? "writes" : "reads",
             frozen_kind == KindRead ? "reads" : "writes"
             ));
      slices.frozen[0][0][frozen_kind] = 0;
    endtask

    function port_burst make_line_read(addr_t offset, bit [ReqIdWidth-1:0] id);
      port_burst burst;
      burst = new(0);
      burst.burst = BurstIncr;
      burst.size = 3'd5;
      burst.len = 8'd1;
      burst.addr = RegionBase + offset;
      burst.id = id;
      burst.user = '0;
      burst.plan();
      return burst;
    endfunction

    // A read behind an older same-ID read of its line waits for that read's
    // first beat, and the read behind it does not wait
    task check_parking();
      port_burst first, parked, behind;
      line_t line;
      first  = make_line_read(addr_t'(32'h3_8000), 8'h33);
      parked = make_line_read(addr_t'(32'h3_8000), 8'h33);
      behind = make_line_read(addr_t'(32'h3_9040), 8'h33);
      if (conflicts(first) || conflicts(behind)) return;
      line = first.lines[0];
      slices.extra_delay[line] = 80;
      add_burst(first);
      while (first.req_cycle < 0) step();
      slices.extra_delay.delete();
      add_burst(parked);
      add_burst(behind);
      while (!first.complete || !parked.complete || !behind.complete) step();
      if (parked.req_cycle <= first.first_data_cycle)
        fail($sformatf(
             "same-ID read of line %0h sent in cycle %0d, before the first beat in %0d",
             line,
             parked.req_cycle,
             first.first_data_cycle
             ));
      if (behind.req_cycle < 0 || behind.req_cycle >= first.first_data_cycle)
        fail($sformatf(
             "read behind a parked one sent in cycle %0d, first beat in %0d",
             behind.req_cycle,
             first.first_data_cycle
             ));
      run_cycles(4);
    endtask

    // ARIDs take turns on R. With R stalled, three ARIDs queue chains of
    // different lengths, one of them partly a four-line burst. Once R opens,
    // between two pieces of one ARID every other ARID that still has pieces
    // sends exactly one. The first three pieces may have started before every
    // line was in, so windows start from the third.
    task check_turns_r();
      localparam int Started = 2;
      localparam int Ids = 3;
      localparam int Lines[Ids] = '{6, 4, 2};
      port_burst reads[$];
      int waited;
      r_ready_percent = 0;
      ar_percent = 100;
      for (int id = 0; id < Ids; id++) begin
        for (int n = 0; n < Lines[id]; n++) begin
          port_burst burst;
          burst =
              make_line_read(addr_t'(32'h3_c000) + addr_t'((id * 8 + n) * 32'h140), 8'(8'h60 + id));
          if (conflicts(burst)) continue;
          add_burst(burst);
          reads.push_back(burst);
        end
      end
      begin
        port_burst burst;
        burst = new(0);
        burst.burst = BurstIncr;
        burst.size = 3'd5;
        burst.len = 8'd7;
        burst.addr = RegionBase + addr_t'(32'h3_e000);
        burst.id = 8'h60;
        burst.user = '0;
        burst.plan();
        if (!conflicts(burst)) begin
          add_burst(burst);
          reads.push_back(burst);
        end
      end

      // Every line in the reorder buffer before R opens
      waited = 0;
      while ((ar_queue.size() != 0 || !slices.empty()) && waited < 1000) begin
        step();
        waited++;
      end
      run_cycles(4);
      if (waited >= 1000) fail("lines for the turn check did not arrive");

      piece_log.delete();
      log_pieces = 1;
      r_ready_percent = 100;
      foreach (reads[i]) while (!reads[i].complete) step();
      log_pieces = 0;
      ar_percent = 50;

      for (int i = Started; i < piece_log.size(); i++) begin
        int next;
        next = -1;
        for (int j = i + 1; j < piece_log.size() && next < 0; j++)
        if (piece_log[j] == piece_log[i]) next = j;
        if (next < 0) continue;
        for (int other = 0; other < Ids; other++) begin
          bit [ReqIdWidth-1:0] id;
          int between;
          int later;
          id = 8'(8'h60 + other);
          if (id == piece_log[i]) continue;
          between = 0;
          later   = 0;
          for (int j = i + 1; j < piece_log.size(); j++) begin
            if (piece_log[j] == id) begin
              later++;
              if (j < next) between++;
            end
          end
          if (later != 0 && between != 1)
            fail($sformatf(
                 "ID %0h sent pieces %0d and %0d with %0d pieces of ID %0h between",
                 piece_log[i],
                 i,
                 next,
                 between,
                 id
                 ));
        end
      end
      run_cycles(4);
    endtask

    // A miss of one ARID returns with 16 same-ID hits queued behind it, and a
    // hit of another ARID arrives just after. That hit waits for at most the
    // piece on R and the beats already queued, not for the rest of the chain.
    task check_fair_r();
      localparam int Hits = 16;
      port_burst miss;
      port_burst fast;
      port_burst hits[$];
      int behind;
      miss = make_line_read(addr_t'(32'h3_d000), 8'h70);
      if (conflicts(miss)) return;
      ar_percent = 100;
      slices.extra_delay[miss.lines[0]] = 80;
      add_burst(miss);
      while (miss.req_cycle < 0) step();
      slices.extra_delay.delete();
      for (int n = 0; n < Hits; n++) begin
        port_burst burst;
        burst = make_line_read(addr_t'(32'h3_d040) + addr_t'(n * 32'h140), 8'h70);
        if (conflicts(burst)) continue;
        add_burst(burst);
        hits.push_back(burst);
      end
      while (cycle < miss.req_cycle + 80) step();
      fast = make_line_read(addr_t'(32'h3_f000), 8'h71);
      if (conflicts(fast)) return;
      add_burst(fast);
      while (!fast.complete) step();
      foreach (hits[i]) while (!hits[i].complete) step();
      ar_percent = 50;

      behind = 0;
      foreach (hits[i]) if (hits[i].first_r_cycle > fast.first_r_cycle) behind++;
      $display("port_tb: hit of ID 71 waited %0d cycles on R, ahead of %0d of %0d ID 70 hits",
               fast.first_r_cycle - fast.first_data_cycle, behind, hits.size());
      if (behind < Hits / 2)
        fail($sformatf("ID 71 arrived with only %0d of the ID 70 hits still waiting", behind));
      if (fast.first_r_cycle > fast.first_data_cycle + 6)
        fail($sformatf(
             "hit of ID 71 waited on R from cycle %0d to %0d behind the ID 70 chain",
             fast.first_data_cycle,
             fast.first_r_cycle
             ));
      run_cycles(4);
    endtask

    // With R stopped the reorder buffer fills and ARREADY falls, but no read it
    // has taken waits for an entry: each sends its first line request two
    // cycles after its AR. A 16-line burst taken with four entries left keeps
    // ARREADY low until its last piece has an entry.
    task check_full_rob_accept();
      localparam int Reads = Cfg.RobEntries + 8;
      localparam int LongAt = Cfg.RobEntries - 2;
      port_burst reads[$];
      int stalled;
      int claimed;
      int waited;
      bit all_done;
      r_ready_percent = 0;
      ar_percent = 100;
      for (int n = 0; n < Reads; n++) begin
        port_burst burst;
        if (n == LongAt) begin
          burst = new(0);
          burst.burst = BurstIncr;
          burst.size = 3'd5;
          burst.len = 8'd31;
          burst.addr = RegionBase + addr_t'(32'h3_a000);
          burst.id = 8'h5a;
          burst.user = '0;
          burst.plan();
        end else begin
          burst = make_line_read(addr_t'(32'h3_4000) + addr_t'(n * 32'h40), 8'(n % 16));
        end
        if (conflicts(burst)) continue;
        add_burst(burst);
        reads.push_back(burst);
      end

      // Fill until ARREADY has stayed low for a while
      stalled = 0;
      waited  = 0;
      while (stalled < 60 && waited < 2000) begin
        step();
        waited++;
        if (vif.axi_req.ar_valid && !vif.axi_rsp.ar_ready) stalled++;
        else stalled = 0;
      end
      claimed = 0;
      foreach (reads[i]) if (reads[i].addr_done) claimed += reads[i].piece_line.size();
      if (stalled < 60) fail("ARREADY did not fall with R stopped");
      if (claimed < Cfg.RobEntries)
        fail($sformatf(
             "ARREADY fell with %0d read pieces taken, fewer than the %0d entries",
             claimed,
             Cfg.RobEntries
             ));

      // Open R and let everything finish
      r_ready_percent = 100;
      waited = 0;
      all_done = 0;
      while (!all_done && waited < 3000) begin
        step();
        waited++;
        all_done = 1;
        foreach (reads[i]) if (!reads[i].complete) all_done = 0;
      end
      if (!all_done) fail("reads taken after the reorder buffer filled did not finish");
      foreach (reads[i])
        if (reads[i].req_cycle != reads[i].addr_cycle + 2)
          fail($sformatf(
               "%s: AR in cycle %0d, first line request in cycle %0d",
               reads[i].describe(),
               reads[i].addr_cycle,
               reads[i].req_cycle
               ));
      ar_percent = 50;
      run_cycles(4);
    endtask

    // WRAP at every size, length and start offset, writes first and then reads
    task sweep_wrap(bit write);
      int count;
      count = 0;
      for (int size = 0; size <= 5; size++) begin
        for (int beats = 2; beats <= 16; beats *= 2) begin
          int container;
          int span;
          container = beats << size;
          span = (container > LineBytes) ? container : LineBytes;
          for (int start = 0; start < span; start += (1 << size)) begin
            port_burst burst;
            int offset;
            burst = new(write);
            burst.burst = BurstWrap;
            burst.size = 3'(size);
            burst.len = 8'(beats - 1);
            offset = 32'h3_0000 + (count % 64) * 512 + start;
            burst.addr = RegionBase + addr_t'(offset);
            burst.id = 8'($urandom_range(7));
            burst.user = 6'($urandom_range(63));
            burst.plan();
            while (conflicts(burst)) step();
            add_burst(burst);
            while (ar_queue.size() > 4 || aw_queue.size() > 4) step();
            count++;
          end
        end
      end
    endtask

    // Random traffic for a number of bursts
    task random_phase(int bursts, int limit);
      int start;
      int waited;
      start = reads_done + writes_done;
      generating = 1;
      waited = 0;
      while (reads_done + writes_done - start < bursts && waited < limit) begin
        step();
        waited++;
      end
      generating = 0;
      if (waited >= limit)
        fail($sformatf("only %0d of %0d bursts done", reads_done + writes_done - start, bursts));
    endtask

    task run();
      idle_inputs();
      configure();
      vif.rst_ni = 0;
      repeat (3) @(negedge vif.clk_i);
      vif.rst_ni = 1;
      run_cycles(3);

      // Contract timing on an idle port
      slices.set_contract();
      check_read_timing(20);
      check_window_write(6);
      check_hit_passes_miss();
      drain(500);
      check_source_independence();
      drain(500);
      check_kind_independence(KindRead);
      drain(500);
      check_kind_independence(KindWrite);
      drain(500);
      check_parking();
      drain(500);
      check_turns_r();
      drain(500);
      check_fair_r();
      drain(500);
      check_full_rob_accept();
      drain(500);

      // Fast slices, no backpressure
      slices.set_fast();
      sweep_wrap(1);
      drain(5000);
      sweep_wrap(0);
      drain(5000);
      random_phase(1500, 40000);
      drain(2000);

      // Slow and reordering slices, backpressure, errors, accept_i low at times
      slices.set_random();
      slices.poison_on = 1;
      r_ready_percent = 60;
      b_ready_percent = 50;
      accept_low_percent = 10;
      ar_percent = 70;
      max_reads = 24;
      random_phase(1500, 80000);

      // One ARID and AWID for everything: order across slices
      port_burst::single_id = 1;
      random_phase(400, 40000);
      port_burst::single_id = 0;

      // R stopped while reads keep coming: the reorder buffer fills
      r_ready_percent = 0;
      max_reads = 40;
      allow_long = 0;
      generating = 1;
      run_cycles(400);
      generating = 0;
      r_ready_percent = 80;
      drain(20000);
      if (read_pieces_peak < Cfg.RobEntries)
        $display("note: reorder buffer peak %0d of %0d entries", read_pieces_peak, Cfg.RobEntries);
      allow_long = 1;

      // Reset in the middle of traffic, then a read in the first cycle out of reset
      generating = 1;
      run_cycles(150);
      reset_port(4, 1);
      random_phase(300, 30000);
      drain(20000);

      // Reset alone, then more traffic
      reset_port(2, 0);
      slices.set_fast();
      slices.poison_on = 0;
      r_ready_percent = 100;
      b_ready_percent = 100;
      accept_low_percent = 0;
      random_phase(200, 10000);
      drain(2000);
    endtask
  endclass

endpackage
