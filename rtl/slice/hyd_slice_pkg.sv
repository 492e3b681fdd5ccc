// Types passed between the units of a slice
package hyd_slice_pkg;

  import hyd_pkg::*;

  // Sizes fixed for every build
  localparam int unsigned NumReadSlots = 5;
  localparam int unsigned ReadSlotWidth = 3;
  localparam int unsigned MaxMerged = 4;
  localparam int unsigned MergeCountWidth = 3;
  localparam int unsigned SlotIdxWidth = 6;
  localparam int unsigned WbSeqWidth = 8;
  localparam int unsigned RrpvWidth = 2;
  localparam int unsigned RrpvInsert = 2;
  localparam int unsigned RspDepth = 4;
  localparam int unsigned MshrRspDepth = 2;
  localparam int unsigned AckDepth = 4;
  localparam int unsigned SetIdxWidth = 10;
  localparam int unsigned AgeLimit = 16;

  // Each bank's tag RAM and data array are split by the set bit above the bank bit
  localparam int unsigned SubBanks = 2;

  // Array reservation patterns, fixed at issue from the operation's kind
  typedef enum logic [2:0] {
    ResvLookup  = 3'd0,
    ResvPartial = 3'd1,
    ResvFill    = 3'd2,
    ResvWalk    = 3'd3,
    ResvInit    = 3'd4
  } hyd_resv_e;

  localparam int unsigned NumResvKinds = 5;

  typedef enum logic [2:0] {
    OpNone  = 3'd0,
    OpRead  = 3'd1,
    OpWrite = 3'd2,
    OpFill  = 3'd3,
    OpInit  = 3'd4,
    OpWalk  = 3'd5
  } hyd_op_e;

  // Operation leaving issue for S0
  typedef struct packed {
    logic valid;
    hyd_op_e op;
    logic [SlotIdxWidth-1:0] slot;
    logic [MshrIdxWidth-1:0] mshr;
    logic [LineAddrWidth-1:0] line;
    logic partial;
    logic full;
    logic reserved;
    logic [PortIdWidth-1:0] port;
    logic [RobIdxWidth-1:0] tag;
    logic [AgeWidth-1:0] age;
    logic crit_beat;
    logic [PartIdWidth-1:0] part;
    logic stash;
    logic window_hit;
    logic [EventIdWidth-1:0] event_id;
    logic event_en;
    logic queued;
    logic token;
  } hyd_op_t;

  // Read parked in a bank's wait queue, with what it waits for
  typedef struct packed {
    logic [LineAddrWidth-1:0] line;
    logic [PortIdWidth-1:0] port;
    logic [RobIdxWidth-1:0] tag;
    logic [AgeWidth-1:0] age;
    logic crit_beat;
    logic [PartIdWidth-1:0] part;
    logic stash;
    logic window_hit;
    logic wait_any;
    logic [MshrIdxWidth-1:0] wait_idx;
  } hyd_wait_entry_t;

  // Line state of one way
  typedef struct packed {
    logic valid;
    logic dirty;
    logic stash;
    logic [PartIdWidth-1:0] owner;
    logic [RrpvWidth-1:0] rrpv;
    logic parity;
  } hyd_way_state_t;

  // MSHR allocation or merge from a bank at S1
  typedef struct packed {
    logic alloc;
    logic merge;
    logic [MshrIdxWidth-1:0] idx;
    logic token;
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
    logic fill_needed;
    logic wbb_copy;
    logic [WbbIdxWidth-1:0] wbb_idx;
    logic wbb_wait;
    logic [WbSeqWidth-1:0] wbb_seq;
    logic [LineMaskWidth-1:0] mask;
    logic [LineDataWidth-1:0] data;
  } hyd_mshr_upd_t;

  // MSHR contents seen by a bank at S1
  typedef struct packed {
    logic has_reads;
    logic [MergeCountWidth-1:0] merged;
    logic written_any;
    logic fill_err;
    logic flush_mark;
    logic [LineAddrWidth-1:0] line;
    logic [PartIdWidth-1:0] part;
    logic stash;
    logic window_hit;
    logic [EventIdWidth-1:0] event_id;
    logic event_en;
    logic [WordsPerLine-1:0] poison;
    logic [LineMaskWidth-1:0] mask;
    logic [LineDataWidth-1:0] data;
  } hyd_mshr_view_t;

  // Read response waiting for the return path
  typedef struct packed {
    logic [RobIdxWidth-1:0] tag;
    logic err;
    logic [LineDataWidth-1:0] data;
  } hyd_rsp_line_t;

  // Line count changes from one bank
  typedef struct packed {
    logic add;
    logic [PartIdWidth-1:0] add_part;
    logic add_dirty;
    logic add_stash;
    logic remove;
    logic [PartIdWidth-1:0] remove_part;
    logic remove_dirty;
    logic remove_stash;
    logic dirty_inc;
    logic [PartIdWidth-1:0] dirty_part;
  } hyd_count_upd_t;

  // Scope of a walker pass, fixed while the pass runs
  typedef struct packed {
    logic invalidate;
    logic [NumPartitions-1:0] parts;
    logic range_en;
    logic [LineAddrWidth-1:0] range_base;
    logic [LineAddrWidth-1:0] range_limit;
  } hyd_walk_scope_t;

  // Slice-side record of an MSHR that a fill pass needs beside its view
  typedef struct packed {
    logic mark;
    logic mark_inv;
    logic event_en;
    logic [EventIdWidth-1:0] event_id;
  } hyd_pass_info_t;

  // MSHR fields that a fill pass takes at S0
  typedef struct packed {
    logic written_any;
    logic fill_err;
    logic [PartIdWidth-1:0] part;
    logic stash;
  } hyd_pass_view_t;

  // What an operation does in S2..S4
  typedef struct packed {
    logic valid;
    hyd_op_e op;
    logic reserved;
    logic respond;
    logic rsp_err;
    logic data_read;
    logic data_write;
    logic merge_write;
    logic install;
    logic victim_wb;
    logic write_through;
    logic wt_hit;
    logic partial_wb;
    logic event_pulse;
    logic event_after_b;
    logic [EventIdWidth-1:0] event_id;
    logic [3:0] way;
    logic [SetIdxWidth-2:0] set;
    logic [LineAddrWidth-1:0] line;
    logic [LineAddrWidth-1:0] victim_line;
    logic [PortIdWidth-1:0] port;
    logic [RobIdxWidth-1:0] tag;
    logic [AgeWidth-1:0] age;
    logic crit_beat;
  } hyd_stage_t;

  // Sub-bank of a hashed line address within its bank
  function automatic logic sub_bank(hyd_cfg_t cfg, logic [LineAddrWidth-1:0] line);
    return line[$clog2(cfg.NumSlices)+1];
  endfunction

  function automatic logic way_state_parity(hyd_way_state_t state);
    return ^{state.valid, state.dirty, state.stash, state.owner, state.rrpv};
  endfunction

endpackage
