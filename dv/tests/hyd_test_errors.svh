// Error paths with error injection and the memory model: SECDED, tag parity, memory
// responses and poison through maintenance and write-through

class hyd_test_err_base extends hyd_test_ext;
  function new(hyd_env e);
    super.new(e);
  endfunction

  // Reads of other lines of one set, enough to push a line out under SRRIP
  task evict_set_lines(int unsigned slice, int unsigned set, int unsigned first_tag);
    hyd_axi_txn list[$];
    for (int unsigned k = 0; k < 64; k++)
      list.push_back(rd_line(k % NumReq, addr_of(slice, set, first_tag + k), 0, 1, 0));
    wait_all(list);
  endtask

  task expect_log(int unsigned kind, int unsigned slice, addr_t a, bit with_set);
    bit [31:0] want;
    bit [31:0] mask;
    want = (kind << 4) | (slice << 8) | 1;
    mask = 32'h0000_0371;
    if (with_set) begin
      want |= set_of(a) << 16;
      mask |= 32'h03ff_0000;
    end
    expect_reg(OffErrLogInfo, want, mask, "ERR_LOG_INFO:");

    // The tag of a parity error is not known, so only the data and memory errors name the line
    if (kind == ErrKindTagParity) return;
    expect_reg(OffErrLogAddrLo, {a[31:6], 6'b0}, '1, "ERR_LOG_ADDR_LO:");
    expect_reg(OffErrLogAddrHi, a[39:32], '1, "ERR_LOG_ADDR_HI:");
  endtask

  task expect_irq(bit level, string what);
    env.wait_cycles(3);
    if (env.ctrl.irq !== level) tb_error($sformatf("irq_o is %b %s", env.ctrl.irq, what));
  endtask

  // Memory words other than the poisoned ones hold the model's bytes
  function void expect_memory_words(addr_t a, bit [WordsPerLine-1:0] poison, string what);
    line_data_t mem;
    line_data_t want;
    bit [WordsPerLine-1:0] seen;
    mem  = env.dram.read_line(line_of(a));
    want = line_image(a);
    seen = env.dram.read_poison(line_of(a));
    if (seen != poison)
      tb_error($sformatf(
               "%s: memory poison bits of %010h are %08b, expected %08b", what, a, seen, poison));
    for (int w = 0; w < WordsPerLine; w++) begin
      if (!poison[w] && mem[w*64+:64] != want[w*64+:64]) begin
        tb_error($sformatf(
                 "%s: memory word %0d of %010h is %016h, expected %016h",
                 what,
                 w,
                 a,
                 mem[w*64+:64],
                 want[w*64+:64]
                 ));
      end
    end
  endfunction
endclass

// An injected single-bit error is corrected and counted on every read
class hyd_test_err_single_bit extends hyd_test_err_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    wait_ready();
    start_monitors();
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn w;
      hyd_axi_txn list[$];
      addr_t a;
      a = addr_of(s, 100 + s, 3);
      clear_errors();
      wr(OffErrInject, s);
      w = wr_line(0, a);
      env.wait_txn(w);
      quiesce();
      for (int k = 0; k < 3; k++) begin
        hyd_axi_txn r;
        r = rd_line(k % NumReq, a);
        env.wait_txn(r);
      end
      expect_reg(OffErrCount, 3, '1, "ERR_COUNT of corrected errors:");
      expect_reg(OffErrStatus, 32'h1, 32'h1f, "ERR_STATUS:");
      expect_log(ErrKindCorrected, s, a, 1);
      expect_reg(OffIrqStatus, 32'h100, 32'h1f00, "IRQ_STATUS:");
      expect_irq(0, "with only a corrected error, whose interrupt is disabled at reset");
      wr(OffIrqEnable, 32'h1f00);
      expect_irq(1, "with the corrected-error interrupt enabled");
      wr(OffIrqEnable, 32'h1e00);
      expect_irq(0, "after the corrected-error interrupt was disabled again");
    end
    clear_errors();
    finish_checks();
  endtask
endclass

// An injected double-bit error answers SLVERR on every beat and is logged
class hyd_test_err_double_bit extends hyd_test_err_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    bit [31:0] v;
    wait_ready();
    start_monitors();
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn w;
      hyd_axi_txn r;
      addr_t a;
      a = addr_of(s, 120 + s, 3);
      clear_errors();
      wr(OffErrInject, 32'h100 | s);
      w = wr_line(0, a);
      env.wait_txn(w);
      quiesce();
      r = rd_line(1 % NumReq, a);
      r.expect_slverr = 1;
      env.wait_txn(r);
      r = rd_bytes(2 % NumReq, a + 40, 3);
      r.expect_slverr = 1;
      env.wait_txn(r);
      rd(OffErrCount + 4, v);
      if (v == 0) tb_error("ERR_COUNT of uncorrectable errors stayed 0");
      expect_reg(OffErrStatus, 32'h2, 32'h1f, "ERR_STATUS:");
      expect_log(ErrKindUncorrectable, s, a, 1);
      expect_irq(1, "after an uncorrectable error");

      // Overwriting the whole bad word makes the line good again
      w = wr_bytes(0, a, 8);
      env.wait_txn(w);
      r = rd_line(3 % NumReq, a);
      env.wait_txn(r);
    end
    clear_errors();
    expect_irq(0, "after the errors were cleared");
    finish_checks();
  endtask
endclass

// A tag parity error answers SLVERR, invalidates the way and logs set and way
class hyd_test_err_tag_parity extends hyd_test_err_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    bit [31:0] v;
    wait_ready();
    start_monitors();
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn r;
      hyd_axi_txn w;
      addr_t x;
      addr_t y;
      x = addr_of(s, 200 + s, 4);
      y = addr_of(s, 240 + s, 4);

      // A clean line installed with a bad tag: the next lookup answers SLVERR and drops it
      clear_errors();
      wr(OffErrInject, 32'h10 | s);
      r = rd_line(0, x);
      env.wait_txn(r);
      quiesce();
      r = rd_line(1 % NumReq, x);
      r.expect_slverr = 1;
      env.wait_txn(r);
      rd(OffErrCount + 8, v);
      if (v == 0) tb_error("ERR_COUNT of tag parity errors stayed 0");
      expect_reg(OffErrStatus, 32'h4, 32'h1f, "ERR_STATUS:");
      expect_log(ErrKindTagParity, s, x, 1);
      expect_irq(1, "after a tag parity error");
      r = rd_line(2 % NumReq, x);
      env.wait_txn(r);
      if (was_hit(r)) tb_error($sformatf("line %010h still hit after its way was invalidated", x));

      // A write that sees the error answers SLVERR on B and writes nothing
      clear_errors();
      wr(OffErrInject, 32'h10 | s);
      r = rd_line(0, y);
      env.wait_txn(r);
      quiesce();
      w = wr_bytes(1 % NumReq, y + 8, 8, 0, 0);
      w.expect_slverr = 1;
      env.wait_txn(w);
      quiesce();
      resync_line(line_of(y));
      r = rd_line(2 % NumReq, y, 0, 1, 0);
      env.wait_txn(r);
    end
    clear_errors();
    finish_checks();
  endtask
endclass

// Memory SLVERR and DECERR on fills and write-backs: status, counters, log and interrupt
class hyd_test_err_mem_resp extends hyd_test_err_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn r;
    hyd_axi_txn w;
    addr_t x;
    addr_t y;
    addr_t z;
    addr_t u;
    env.set_latency(60);
    wait_ready();
    start_monitors();
    clear_errors();
    x = addr_of(0, 300, 5);
    y = addr_of(NumSlices - 1, 301, 5);
    z = addr_of(1 % NumSlices, 310, 5);
    u = addr_of(0, 320, 5);

    // Fill errors answer SLVERR and install nothing
    env.dram.inject_read_error(line_of(x), RespSlverr, 1);
    r = rd_line(0, x);
    r.expect_slverr = 1;
    env.wait_txn(r);
    quiesce();
    expect_reg(OffErrStatus, 32'h8, 32'h1f, "ERR_STATUS after a fill SLVERR:");
    expect_reg(OffErrCount + 12, 1, '1, "ERR_COUNT of fills:");
    expect_log(ErrKindFill, slice_of(x), x, 0);
    expect_irq(1, "after a fill error");
    r = rd_line(1 % NumReq, x);
    env.wait_txn(r);
    if (was_hit(r)) tb_error("a line whose fill failed was installed");
    env.dram.inject_read_error(line_of(y), RespDecerr, 1);
    r = rd_line(2 % NumReq, y);
    r.expect_slverr = 1;
    env.wait_txn(r);
    quiesce();
    expect_reg(OffErrCount + 12, 2, '1, "ERR_COUNT of fills after a DECERR:");
    expect_log(ErrKindFill, slice_of(x), x, 0);

    // The interrupt follows IRQ_ENABLE and IRQ_STATUS
    wr(OffIrqEnable, 0);
    expect_irq(0, "with every interrupt disabled");
    wr(OffIrqEnable, 32'h1e00);
    expect_irq(1, "with the fill interrupt enabled again");
    wr(OffIrqStatus, 32'h800);
    expect_irq(0, "after IRQ_STATUS.FILL was cleared");
    expect_reg(OffErrStatus, 32'h8, 32'h1f, "ERR_STATUS after clearing IRQ_STATUS:");

    // A write-back error from CLEAN is logged
    wr(OffErrLogInfo, 1);
    w = wr_line(0, z);
    env.wait_txn(w);
    quiesce();
    env.dram.write_err[line_of(z)] = RespSlverr;
    maint(OpClean, ScopeAddrRange, 0, z, z);
    quiesce();
    expect_reg(OffErrStatus, 32'h18, 32'h1f, "ERR_STATUS after a write SLVERR:");
    expect_reg(OffErrCount + 16, 1, '1, "ERR_COUNT of writes:");
    expect_log(ErrKindWrite, slice_of(z), z, 0);
    expect_reg(OffIrqStatus, 32'h1000, 32'h1000, "IRQ_STATUS after a write error:");
    expect_irq(1, "after a write error");
    env.dram.write_err.delete(line_of(z));

    // And one from an eviction; the lost bytes are memory's again
    w = wr_line(1 % NumReq, u);
    env.wait_txn(w);
    quiesce();
    env.dram.write_err[line_of(u)] = RespDecerr;
    evict_set_lines(slice_of(u), set_of(u), 100);
    quiesce();
    expect_reg(OffErrCount + 16, 2, '1, "ERR_COUNT of writes after an eviction DECERR:");
    env.dram.write_err.delete(line_of(u));
    resync_line(line_of(u));
    r = rd_line(2 % NumReq, u, 0, 1, 0);
    env.wait_txn(r);
    clear_errors();
    finish_checks();
  endtask
endclass

// Poison kept through CLEAN, write-through, eviction and refetch
class hyd_test_dr09_poison_maint extends hyd_test_err_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(60);
    wait_ready();
    start_monitors();
    set_part(1, 16'hffff, 0, 0);
    for (int s = 0; s < NumSlices; s++) begin
      hyd_axi_txn w;
      hyd_axi_txn r;
      addr_t x;
      addr_t y;
      addr_t z;
      x = addr_of(s, 400 + s, 6);
      y = addr_of(s, 440 + s, 6);
      z = addr_of(s, 480 + s, 6);

      // CLEAN writes the bad word with its poison bit
      wr(OffErrInject, 32'h100 | s);
      w = wr_line(0, x);
      env.wait_txn(w);
      quiesce();
      maint(OpClean, ScopeAddrRange, 0, x, x);
      quiesce();
      expect_memory_words(x, 8'h01, "after CLEAN");
      r = rd_line(1 % NumReq, x);
      r.expect_slverr = 1;
      env.wait_txn(r);

      // Refetched from memory, the word is still bad
      evict_set_lines(s, 400 + s, 200);
      r = rd_line(2 % NumReq, x, 0, 1, 0);
      r.expect_slverr = 1;
      env.wait_txn(r);
      if (was_hit(r)) tb_error($sformatf("line %010h was not evicted before the refetch", x));

      // Written through at a zero cap, the merged line carries the poison
      wr(OffErrInject, 32'h100 | s);
      w = wr_line(0, y, part_user(1));
      env.wait_txn(w);
      quiesce();
      w = wr_bytes(1 % NumReq, y + 32, 8, part_user(1));
      env.wait_txn(w);
      quiesce();
      expect_memory_words(y, 8'h01, "after a write-through");
      r = rd_line(2 % NumReq, y, part_user(1));
      r.expect_slverr = 1;
      env.wait_txn(r);

      // Evicted dirty, the word leaves with WUSER set
      wr(OffErrInject, 32'h100 | s);
      w = wr_line(0, z);
      env.wait_txn(w);
      quiesce();
      evict_set_lines(s, 480 + s, 300);
      quiesce();
      expect_memory_words(z, 8'h01, "after eviction");
    end
    clear_errors();
    finish_checks();
  endtask
endclass
