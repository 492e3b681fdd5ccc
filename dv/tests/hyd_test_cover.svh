// Tests that reach cover points the other tests leave open

// Reset asserted during the initialization walk, and again on an idle cache. Traffic
// after the last release must match the reference model.
class hyd_test_reset_during_init extends hyd_test_ext;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];

    // The ports stay closed until every slice has initialized
    env.wait_cycles(40);
    if (env.req[0].first_accept >= 0) tb_error("ports accepted before the first reset, init too short");
    env.reset(8);
    env.wait_cycles(20 + $urandom_range(40, 0));
    if (env.req[0].first_accept >= 0) tb_error("ports accepted during the second initialization");
    env.reset(4);
    wait_ready();

    // Idle, nothing ever sent
    env.wait_cycles(200);
    env.reset(8);
    wait_ready();

    start_monitors();
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 8; k++) list.push_back(wr_line(k % NumReq, addr_of(s, 20 + k, 3)));
    end
    wait_all(list);
    list.delete();
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 8; k++) list.push_back(rd_line((k + 1) % NumReq, addr_of(s, 20 + k, 3)));
      for (int k = 0; k < 4; k++) list.push_back(rd_line(k % NumReq, addr_of(s, 60 + k, 7)));
    end
    wait_all(list);
    finish_checks();
  endtask
endclass

// Dirty victims of one set of slice 0 keep its memory port at 64 writes waiting for B,
// because the memory answers B late
class hyd_test_tracker_full extends hyd_test_ext;
  localparam int unsigned Lines = 96;
  localparam int unsigned SlowB = 3000;
  localparam int unsigned TrackerLimit = 64;

  int unsigned peak;
  bit watching;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task watch_writes();
    while (watching) begin
      env.wait_cycles(1);
      foreach (env.mem[m]) if (env.mem[m].writes_outstanding > peak) peak = env.mem[m].writes_outstanding;
    end
  endtask

  task body();
    hyd_axi_txn list[$];

    wait_ready();
    start_monitors();
    env.set_latency(SlowB);
    watching = 1;
    fork
      watch_writes();
    join_none

    // Full-line writes need no fill, so only the write-backs wait on the memory
    for (int k = 0; k < Lines; k++) list.push_back(wr_line(k % NumReq, addr_of(0, 9, 100 + k)));
    wait_all(list);
    list.delete();
    quiesce();
    watching = 0;
    tb_measure("peak_writes_outstanding", real'(peak), "writes");
    if (peak != TrackerLimit)
      tb_error($sformatf("peak of %0d writes waiting for B, expected %0d", peak, TrackerLimit));

    // Every line reads back its data, from the cache or from memory
    env.set_latency(60);
    for (int k = 0; k < Lines; k++) list.push_back(rd_line(k % NumReq, addr_of(0, 9, 100 + k)));
    wait_all(list);
    finish_checks();
  endtask
endclass

// Partition 1 reaches its dirty cap, which equals its high watermark share, with no
// operation running, so the cleaner runs for the partition at its cap
class hyd_test_cap_clean extends hyd_test_ext;
  localparam int unsigned Share = 8;
  localparam int unsigned PerSlice = 40;

  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn list[$];
    bit [31:0] dirty;
    bit [31:0] valid;
    int unsigned in_memory;

    wait_ready();
    start_monitors();
    set_part(0, 16'h0000);
    set_part(1, 16'hffff, 0, Share << SliceShift, Share << SliceShift);
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < PerSlice; k++)
      list.push_back(wr_line(k % NumReq, addr_of(s, 10 + k, 11), part_user(1), 0, 0));
    end
    wait_all(list);
    list.delete();
    quiesce();
    env.wait_cycles(3000);
    quiesce();
    check_caps("after cleaning at the cap", 0, 2);

    // Below the share once cleaned, every line still valid, none lost
    rd(OffCntDirty + CntStride, dirty);
    rd(OffCntValid + CntStride, valid);
    tb_measure("dirty_after_cap_clean", real'(dirty), "lines");
    if (dirty > (Share - 1) * NumSlices)
      tb_error($sformatf("%0d dirty lines left, at most %0d expected", dirty, (Share - 1) * NumSlices));
    if (valid != PerSlice * NumSlices)
      tb_error($sformatf("%0d valid lines, %0d expected", valid, PerSlice * NumSlices));
    in_memory = 0;
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < PerSlice; k++)
      if (memory_matches(line_of(addr_of(s, 10 + k, 11)))) in_memory++;
    end
    if (in_memory + dirty < PerSlice * NumSlices)
      tb_error($sformatf("%0d lines in memory and %0d dirty of %0d", in_memory, dirty,
                         PerSlice * NumSlices));

    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < PerSlice; k++)
      list.push_back(rd_line(k % NumReq, addr_of(s, 10 + k, 11), part_user(1), 1, 0));
    end
    wait_all(list);
    finish_checks();
  endtask
endclass

function automatic hyd_test_base create_cover_test(string name, hyd_env env);
  hyd_test_reset_during_init reset_init;
  hyd_test_tracker_full tracker;
  hyd_test_cap_clean cap;
  case (name)
    "reset_during_init": begin
      reset_init = new(env);
      return reset_init;
    end
    "tracker_full": begin
      tracker = new(env);
      return tracker;
    end
    "cap_clean": begin
      cap = new(env);
      return cap;
    end
    default: return null;
  endcase
endfunction
