// Shared definitions of the Hydroid last-level cache
package hyd_pkg;

  // Fixed widths
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned DataWidth = 256;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned LineDataWidth = 8 * LineBytes;
  localparam int unsigned LineMaskWidth = LineBytes;
  localparam int unsigned BeatsPerLine = LineDataWidth / DataWidth;
  localparam int unsigned WordWidth = 64;
  localparam int unsigned EccWidth = 8;
  localparam int unsigned CodeWordWidth = WordWidth + EccWidth;
  localparam int unsigned WordsPerLine = LineDataWidth / WordWidth;
  localparam int unsigned WordsPerBeat = DataWidth / WordWidth;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned FoldWidth = PageOffsetWidth - LineOffsetWidth;

  // Limits shared by every build
  localparam int unsigned MaxSlices = 4;
  localparam int unsigned SliceIdWidth = 2;
  localparam int unsigned MaxReqPorts = 4;
  localparam int unsigned PortIdWidth = 2;
  localparam int unsigned BanksPerSlice = 2;
  localparam int unsigned MaxWays = 16;
  localparam int unsigned NumPartitions = 16;
  localparam int unsigned PartIdWidth = 4;
  localparam int unsigned NumWindows = 32;
  localparam int unsigned WindowIdWidth = 5;
  localparam int unsigned NumEvents = 32;
  localparam int unsigned EventIdWidth = 5;
  localparam int unsigned NumBankBits = 4;
  localparam int unsigned BitPosWidth = 6;
  localparam int unsigned MshrIdxWidth = 5;
  localparam int unsigned WbbIdxWidth = 4;
  localparam int unsigned RobIdxWidth = 6;
  localparam int unsigned MaxSets = 1024;
  localparam int unsigned LineCountWidth = 20;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned WindowSizeWidth = 5;

  // Bank request buffers keep reads and writes apart, each kind with its own credits
  localparam int unsigned NumReqKinds = 2;
  localparam int unsigned KindRead = 0;
  localparam int unsigned KindWrite = 1;

  // Age stamps, taken at the port's AR or AW handshake from a free-running count.
  // Two stamps compare correctly while they are less than 32,768 cycles apart. A
  // read can wait about ten fill times behind the requests ahead of it (3,400
  // cycles with a 300-cycle memory), so 12 bits were not enough.
  localparam int unsigned AgeWidth = 16;

  // AXI widths
  localparam int unsigned ReqIdWidth = 8;
  localparam int unsigned ReqUserWidth = 6;
  localparam int unsigned MemIdWidth = 8;
  localparam int unsigned MemUserWidth = WordsPerBeat;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;

  // AxUSER fields on requester ports
  localparam int unsigned UserPartLsb = 0;
  localparam int unsigned UserPartValidBit = 4;
  localparam int unsigned UserStashBit = 5;

  typedef enum logic [1:0] {
    BurstFixed = 2'b00,
    BurstIncr  = 2'b01,
    BurstWrap  = 2'b10
  } hyd_burst_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExokay = 2'b01,
    RespSlverr = 2'b10,
    RespDecerr = 2'b11
  } hyd_resp_e;

  // Configuration of one build
  typedef struct packed {
    int unsigned NumSlices;
    int unsigned NumReqPorts;
    int unsigned NumMemPorts;
    int unsigned SetsPerSlice;
    int unsigned NumWays;
    int unsigned NumMshrs;
    int unsigned NumWbbEntries;
    int unsigned RobEntries;
    int unsigned TrackerEntries;
    int unsigned ReqBufDepth;
  } hyd_cfg_t;

  localparam hyd_cfg_t HydArrayCfg = '{
      NumSlices: 4,
      NumReqPorts: 4,
      NumMemPorts: 4,
      SetsPerSlice: 1024,
      NumWays: 16,
      NumMshrs: 32,
      NumWbbEntries: 16,
      RobEntries: 64,
      TrackerEntries: 64,
      ReqBufDepth: 4
  };

  localparam hyd_cfg_t HydEdgeCfg = '{
      NumSlices: 2,
      NumReqPorts: 3,
      NumMemPorts: 1,
      SetsPerSlice: 1024,
      NumWays: 16,
      NumMshrs: 32,
      NumWbbEntries: 16,
      RobEntries: 64,
      TrackerEntries: 64,
      ReqBufDepth: 4
  };

  // Reduced sizes of the same RTL for proofs and layout
  localparam hyd_cfg_t HydReducedCfg = '{
      NumSlices: 4,
      NumReqPorts: 4,
      NumMemPorts: 4,
      SetsPerSlice: 64,
      NumWays: 4,
      NumMshrs: 8,
      NumWbbEntries: 4,
      RobEntries: 16,
      TrackerEntries: 16,
      ReqBufDepth: 4
  };

  // One wait-queue entry per read that the ports can have outstanding
  function automatic int unsigned wait_queue_depth(hyd_cfg_t cfg);
    return cfg.NumReqPorts * cfg.RobEntries;
  endfunction

  // Stamp a was taken strictly before stamp b. Stamps compare correctly while
  // they lie less than half the count range apart.
  function automatic logic age_older(logic [AgeWidth-1:0] a, logic [AgeWidth-1:0] b);
    logic [AgeWidth-1:0] diff;
    diff = b - a;
    return (diff != '0) && !diff[AgeWidth-1];
  endfunction

  // Address layout
  function automatic int unsigned slice_bits(hyd_cfg_t cfg);
    return (cfg.NumSlices > 1) ? $clog2(cfg.NumSlices) : 1;
  endfunction

  function automatic int unsigned set_bits(hyd_cfg_t cfg);
    return $clog2(cfg.SetsPerSlice);
  endfunction

  function automatic int unsigned set_lsb(hyd_cfg_t cfg);
    return LineOffsetWidth + $clog2(cfg.NumSlices);
  endfunction

  function automatic int unsigned tag_lsb(hyd_cfg_t cfg);
    return set_lsb(cfg) + set_bits(cfg);
  endfunction

  function automatic int unsigned tag_bits(hyd_cfg_t cfg);
    return AddrWidth - tag_lsb(cfg);
  endfunction

  // Bank map: up to four DRAM bank bits, each at bit 12 or above
  typedef struct packed {
    logic [NumBankBits-1:0] enable;
    logic [NumBankBits-1:0][BitPosWidth-1:0] position;
  } hyd_bankmap_t;

  // Row k names the bits of address [11:6] that bank bit k flips
  localparam logic [NumBankBits-1:0][FoldWidth-1:0] FoldMatrix = '{
      6'b011010,
      6'b100101,
      6'b010010,
      6'b001001
  };

  function automatic logic [FoldWidth-1:0] bank_fold(logic [AddrWidth-1:0] addr, hyd_bankmap_t map);
    logic [FoldWidth-1:0] fold;
    logic [(1<<BitPosWidth)-1:0] padded;
    // Positions past the address read zero
    padded = (1 << BitPosWidth)'(addr);
    fold   = '0;
    for (int unsigned k = 0; k < NumBankBits; k++) begin
      if (map.enable[k] && padded[map.position[k]]) begin
        fold = fold ^ FoldMatrix[k];
      end
    end
    return fold;
  endfunction

  // Forward hash; bits 12 and up pass through, so applying it twice gives the address back
  function automatic logic [AddrWidth-1:0] addr_hash(logic [AddrWidth-1:0] addr, hyd_bankmap_t map);
    logic [AddrWidth-1:0] hashed;
    hashed = addr;
    hashed[PageOffsetWidth-1:LineOffsetWidth] = addr[PageOffsetWidth-1:LineOffsetWidth] ^
        bank_fold(addr, map);
    return hashed;
  endfunction

  function automatic logic [AddrWidth-1:0] addr_unhash(logic [AddrWidth-1:0] hashed,
                                                       hyd_bankmap_t map);
    return addr_hash(hashed, map);
  endfunction

  function automatic logic [LineAddrWidth-1:0] line_hash(logic [LineAddrWidth-1:0] line,
                                                         hyd_bankmap_t map);
    logic [AddrWidth-1:0] hashed;
    hashed = addr_hash({line, {LineOffsetWidth{1'b0}}}, map);
    return hashed[AddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic logic [LineAddrWidth-1:0] line_unhash(logic [LineAddrWidth-1:0] line,
                                                           hyd_bankmap_t map);
    return line_hash(line, map);
  endfunction

  // Fields of a hashed line address
  function automatic int unsigned line_slice(hyd_cfg_t cfg, logic [LineAddrWidth-1:0] line);
    return (cfg.NumSlices > 1) ? int'(line & LineAddrWidth'(cfg.NumSlices - 1)) : 0;
  endfunction

  function automatic int unsigned line_set(hyd_cfg_t cfg, logic [LineAddrWidth-1:0] line);
    return int'((line >> $clog2(cfg.NumSlices)) & LineAddrWidth'(cfg.SetsPerSlice - 1));
  endfunction

  // Registers to units
  typedef struct packed {
    logic [MaxWays-1:0] way_mask;
    logic [MaxWays-1:0] stash_mask;
    logic [LineCountWidth-1:0] dirty_cap;
    logic [LineCountWidth-1:0] high_watermark;
    logic [LineCountWidth-1:0] stash_limit;
  } hyd_part_cfg_t;

  typedef struct packed {
    logic enable;
    logic [LineAddrWidth-1:0] base;
    logic [WindowSizeWidth-1:0] size_log2;
    logic [PartIdWidth-1:0] part;
    logic [EventIdWidth-1:0] event_id;
  } hyd_window_cfg_t;

  typedef enum logic [1:0] {
    MaintClean    = 2'd0,
    MaintCleanInv = 2'd1,
    MaintFlushAll = 2'd2
  } hyd_maint_op_e;

  typedef enum logic [1:0] {
    ScopeAll   = 2'd0,
    ScopePart  = 2'd1,
    ScopeRange = 2'd2
  } hyd_maint_scope_e;

  typedef struct packed {
    logic start;
    hyd_maint_op_e op;
    hyd_maint_scope_e scope;
    logic [PartIdWidth-1:0] part;
    logic [LineAddrWidth-1:0] range_base;
    logic [LineAddrWidth-1:0] range_limit;
  } hyd_maint_cmd_t;

  typedef struct packed {
    logic arm;
    logic [SliceIdWidth-1:0] slice;
    logic tag_target;
    logic double_bit;
  } hyd_inject_cmd_t;

  typedef struct packed {
    hyd_bankmap_t bankmap;
    hyd_part_cfg_t [NumPartitions-1:0] part;
    hyd_window_cfg_t [NumWindows-1:0] window;
    logic [MaxReqPorts-1:0][PartIdWidth-1:0] default_part;
    hyd_maint_cmd_t maint;
    hyd_inject_cmd_t inject;
    logic hold_requests;
    logic flush_done;
  } hyd_reg_cfg_t;

  // Port to slice line request, without its data
  typedef struct packed {
    logic write;
    logic [LineAddrWidth-1:0] line;
    logic [PortIdWidth-1:0] port;
    logic [RobIdxWidth-1:0] tag;
    logic [AgeWidth-1:0] age;
    logic crit_beat;
    logic [PartIdWidth-1:0] part;
    logic stash;
    logic window_hit;
    logic [EventIdWidth-1:0] event_id;
    logic event_en;
  } hyd_line_info_t;

  // The full request starts with the fields of hyd_line_info_t in the same
  // order, so line_info() and line_req() move them as one slice
  typedef struct packed {
    logic write;
    logic [LineAddrWidth-1:0] line;
    logic [PortIdWidth-1:0] port;
    logic [RobIdxWidth-1:0] tag;
    logic [AgeWidth-1:0] age;
    logic crit_beat;
    logic [PartIdWidth-1:0] part;
    logic stash;
    logic window_hit;
    logic [EventIdWidth-1:0] event_id;
    logic event_en;
    logic [LineMaskWidth-1:0] mask;
    logic [LineDataWidth-1:0] data;
  } hyd_line_req_t;

  localparam int unsigned LineInfoWidth = $bits(hyd_line_info_t);
  localparam int unsigned LineReqWidth = $bits(hyd_line_req_t);

  function automatic hyd_line_info_t line_info(hyd_line_req_t req);
    return hyd_line_info_t'(req[LineReqWidth-1-:LineInfoWidth]);
  endfunction

  function automatic hyd_line_req_t line_req(hyd_line_info_t info, logic [LineMaskWidth-1:0] mask,
                                             logic [LineDataWidth-1:0] data);
    return hyd_line_req_t'({info, mask, data});
  endfunction

  // Slice to port read beat
  typedef struct packed {
    logic [RobIdxWidth-1:0] tag;
    logic [AgeWidth-1:0] age;
    logic beat;
    logic last;
    logic err;
    logic [DataWidth-1:0] data;
  } hyd_rd_beat_t;

  // Slice to port read line, both beats in one transfer
  typedef struct packed {
    logic [RobIdxWidth-1:0]   tag;
    logic [BeatsPerLine-1:0]  err;
    logic [LineDataWidth-1:0] data;
  } hyd_rd_line_t;

  // Slice to port write acknowledge
  typedef struct packed {
    logic [RobIdxWidth-1:0] tag;
    logic err;
  } hyd_wr_ack_t;

  // Slice to memory port
  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic [MshrIdxWidth-1:0]  mshr;
  } hyd_fill_req_t;

  typedef struct packed {
    logic [MshrIdxWidth-1:0] mshr;
    logic beat;
    logic err;
    logic [WordsPerBeat-1:0] poison;
    logic [DataWidth-1:0] data;
  } hyd_fill_beat_t;

  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic [LineMaskWidth-1:0] mask;
    logic [WordsPerLine-1:0]  poison;
    logic [LineDataWidth-1:0] data;
  } hyd_wb_req_t;

  typedef struct packed {
    logic err;
    logic decerr;
  } hyd_wb_done_t;

  // Slice status and events to the registers
  typedef struct packed {
    logic [LineCountWidth-1:0] valid_lines;
    logic [LineCountWidth-1:0] dirty_lines;
    logic [LineCountWidth-1:0] stash_lines;
  } hyd_part_count_t;

  typedef enum logic [2:0] {
    ErrNone       = 3'd0,
    ErrDataSingle = 3'd1,
    ErrDataDouble = 3'd2,
    ErrTagParity  = 3'd3,
    ErrFillResp   = 3'd4,
    ErrWriteResp  = 3'd5
  } hyd_err_kind_e;

  typedef struct packed {
    logic valid;
    hyd_err_kind_e kind;
    logic [SliceIdWidth-1:0] slice;
    logic [9:0] set;
    logic [3:0] way;
    logic [LineAddrWidth-1:0] line;
  } hyd_err_event_t;

  // Event counts that a slice reports each cycle
  localparam int unsigned NumErrKinds = 5;
  localparam int unsigned SliceErrSources = 2 * BanksPerSlice;
  localparam int unsigned SliceReadCountWidth = $clog2(BanksPerSlice + 1);
  localparam int unsigned SliceErrCountWidth = $clog2(SliceErrSources + 1);

  // Entry n of err_count counts the hyd_err_kind_e value n + 1, and err is the
  // lowest-numbered source's event of the same cycle, for the first-error log
  typedef struct packed {
    hyd_part_count_t [NumPartitions-1:0] count;
    logic [NumPartitions-1:0][SliceReadCountWidth-1:0] read_hit;
    logic [NumPartitions-1:0][SliceReadCountWidth-1:0] read_miss;
    logic [NumErrKinds-1:0][SliceErrCountWidth-1:0] err_count;
    hyd_err_event_t err;
    logic init_done;
    logic idle;
    logic empty;
    logic maint_done;
    logic flush_done;
    logic cap_reject;
  } hyd_slice_status_t;

  // Requester AXI4 (slave side of the cache)
  typedef struct packed {
    logic [ReqIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
    logic [ReqUserWidth-1:0] user;
  } hyd_req_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    logic last;
  } hyd_req_w_t;

  typedef struct packed {
    logic [ReqIdWidth-1:0] id;
    logic [1:0] resp;
  } hyd_req_b_t;

  typedef struct packed {
    logic [ReqIdWidth-1:0] id;
    logic [DataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } hyd_req_r_t;

  typedef struct packed {
    hyd_req_ax_t aw;
    logic aw_valid;
    hyd_req_w_t w;
    logic w_valid;
    logic b_ready;
    hyd_req_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } hyd_req_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic ar_ready;
    logic w_ready;
    logic b_valid;
    hyd_req_b_t b;
    logic r_valid;
    hyd_req_r_t r;
  } hyd_req_axi_rsp_t;

  // Memory AXI4 (master side of the cache)
  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [3:0] region;
  } hyd_mem_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrbWidth-1:0] strb;
    logic [MemUserWidth-1:0] user;
    logic last;
  } hyd_mem_w_t;

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    logic [1:0] resp;
  } hyd_mem_b_t;

  typedef struct packed {
    logic [MemIdWidth-1:0] id;
    logic [DataWidth-1:0] data;
    logic [1:0] resp;
    logic [MemUserWidth-1:0] user;
    logic last;
  } hyd_mem_r_t;

  typedef struct packed {
    hyd_mem_ax_t aw;
    logic aw_valid;
    hyd_mem_w_t w;
    logic w_valid;
    logic b_ready;
    hyd_mem_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } hyd_mem_axi_req_t;

  typedef struct packed {
    logic aw_ready;
    logic ar_ready;
    logic w_ready;
    logic b_valid;
    hyd_mem_b_t b;
    logic r_valid;
    hyd_mem_r_t r;
  } hyd_mem_axi_rsp_t;

  // APB4
  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic [2:0] pprot;
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbDataWidth-1:0] pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
  } hyd_apb_req_t;

  typedef struct packed {
    logic pready;
    logic [ApbDataWidth-1:0] prdata;
    logic pslverr;
  } hyd_apb_rsp_t;

endpackage
