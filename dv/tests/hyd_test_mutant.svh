// Tests that separate mutants from the design

// Bank map writes while a miss of an empty cache is still in flight, then on an empty cache
class hyd_test_bankmap_during_miss extends hyd_test_regs_base;
  localparam bit [31:0] MapValue = 32'h9190_8e8d;
  localparam int unsigned FillLatency = 300;

  function new(hyd_env e);
    super.new(e);
  endfunction

  // The model decides: a line that the miss will install makes the cache non-empty
  function bit expect_refusal();
    return pm.lines.size() != 0;
  endfunction

  task empty_cache();
    quiesce();
    maint(OpCleanInv);
    if (pm.lines.size() != 0) tb_error("the model still holds lines after CLEAN_INV of scope all");
  endtask

  // A read miss keeps its requester port busy until its last R beat
  task read_miss_case();
    hyd_axi_txn r;
    longint access_cycle;
    longint done_cycle;
    r = rd_line(0, addr_of(0, 30, 3));
    while (r.t_ax < 0) env.wait_cycles(1);
    env.wait_cycles(4);
    bankmap_write(MapValue, expect_refusal(), access_cycle, done_cycle);
    if (r.t_last_r >= 0 && r.t_last_r < access_cycle)
      tb_error("the read miss ended before the bank map write started, so nothing was in flight");
    if (r.t_last_r < 0 || done_cycle < r.t_last_r)
      tb_error($sformatf(
               "bank map write ended in cycle %0d, before the last R beat of the read miss (%0d)",
               done_cycle,
               r.t_last_r
               ));
    expect_reg(OffBankmap, 0, '1, "BANKMAP after a write during a read miss:");
    tb_info($sformatf("bank map write during a read miss: %0d cycles", done_cycle - access_cycle));
  endtask

  // A partial write miss has its B at once, and only the slice knows that its fill is
  // still on the way, so the drain must wait for the slice itself.
  task write_miss_case(int unsigned slice);
    hyd_axi_txn w;
    addr_t x;
    longint fill_back;
    longint access_cycle;
    longint done_cycle;
    x = addr_of(slice, 40 + slice, 5);
    w = wr_bytes(0, x + 8, 8);
    env.wait_txn(w);
    while (!env.dram.line_was_fetched(line_of(x), w.t_ax)) env.wait_cycles(1);
    fill_back = env.dram.last_ar[line_of(x)] + FillLatency;
    bankmap_write(MapValue, expect_refusal(), access_cycle, done_cycle);
    if (access_cycle >= fill_back)
      tb_error("the fill of the write miss was back before the bank map write started");
    if (done_cycle <= fill_back)
      tb_error($sformatf(
               "bank map write ended in cycle %0d, before the fill of slice %0d could return (%0d)",
               done_cycle,
               slice,
               fill_back
               ));
    expect_reg(OffBankmap, 0, '1, "BANKMAP after a write during a write miss:");
  endtask

  task body();
    longint access_cycle;
    longint done_cycle;
    wait_ready();
    start_monitors();
    start_ready_watch();
    env.set_latency(FillLatency);

    read_miss_case();
    empty_cache();
    for (int unsigned s = 0; s < NumSlices; s++) begin
      write_miss_case(s);
      empty_cache();
    end

    // Empty and quiet: the map is taken
    env.set_latency(60);
    bankmap_write(MapValue, expect_refusal(), access_cycle, done_cycle);
    tb_bankmap = map_of(MapValue);
    expect_reg(OffBankmap, MapValue, '1, "BANKMAP after a write on an empty cache:");
    random_traffic(600, 25);
    finish_checks();
  endtask
endclass

// A miss to a line whose partial-strobe write-back still waits in the slice. Memory
// writes of the port are held so that other write-backs fill the send path ahead of it.
class hyd_test_miss_behind_partial_wb extends hyd_test_ext;
  localparam int unsigned LinesAhead = 6;
  localparam int unsigned UncachedPart = 5;

  function new(hyd_env e);
    super.new(e);
  endfunction

  function int unsigned mem_port_of(addr_t a);
    return slice_of(a) / SlicesPerMem;
  endfunction

  task hold_writes(int unsigned port, bit hold);
    env.mem[port].aw_ready_percent = hold ? 0 : 100;
    env.mem[port].w_hold = hold;
  endtask

  task one_slice(int unsigned slice);
    addr_t x;
    line_t line;
    int unsigned port;
    hyd_axi_txn ahead[$];
    hyd_axi_txn w;
    hyd_axi_txn r;
    line_data_t expected;
    x = addr_of(slice, 700 + slice, 41);
    line = line_of(x);
    port = mem_port_of(x);
    env.dram.inject_read_error(line, RespSlverr, 1);
    env.dram.partial_strobe_ok[line] = 1;
    hold_writes(port, 1);

    // Uncached full lines queue up in the write-back buffer first
    for (int unsigned k = 0; k < LinesAhead; k++)
      ahead.push_back(wr_line(k % NumReq, addr_of(slice, 600 + k, 7), part_user(UncachedPart)));
    wait_all(ahead);

    // The failed fill leaves a partial entry behind them
    w = partial_write(0, x + 16, 16);
    env.wait_txn(w);
    while (!env.dram.line_was_fetched(line, w.t_ax)) env.wait_cycles(1);
    env.wait_cycles(env.mem[port].latency + 40);
    if (env.dram.writes_pending.exists(line) && env.dram.writes_pending[line] != 0)
      tb_error($sformatf(
               "the partial write of line %010h reached memory AW while writes were held", x));

    // Its fill must follow that entry's B, which cannot come while writes are held
    r = line_read(1 % NumReq, x);
    env.wait_cycles(env.mem[port].latency + 100);
    if (env.dram.line_was_fetched(line, r.t_ax))
      tb_error($sformatf(
               "line %010h was fetched while its partial write-back waited in the slice", x));
    if (r.t_last_r >= 0)
      tb_error($sformatf(
               "the read of line %010h returned before its partial write-back had its B", x));
    hold_writes(port, 0);
    env.wait_txn(r);
    expected = line_image(x);
    expect_line(r, expected, "read behind a partial write-back");
    quiesce();
    if (!memory_matches(line))
      tb_error($sformatf("memory line %010h lacks the bytes of the write whose fill failed", x));
    clear_errors();
  endtask

  task body();
    env.set_latency(60);
    wait_ready();
    start_monitors();
    for (int unsigned s = 0; s < NumSlices; s++) one_slice(s);
    random_traffic(400, 25);
    finish_checks();
  endtask
endclass

function automatic hyd_test_base create_mutant_test(string name, hyd_env env);
  hyd_test_bankmap_during_miss bankmap;
  hyd_test_miss_behind_partial_wb partial_wb;
  case (name)
    "bankmap_during_miss": begin
      bankmap = new(env);
      return bankmap;
    end
    "miss_behind_partial_wb": begin
      partial_wb = new(env);
      return partial_wb;
    end
    default: return create_queue_model_test(name, env);
  endcase
endfunction
