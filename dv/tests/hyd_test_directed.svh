// Directed cases from the design reviews

// Register offsets of the register map
localparam bit [ApbAddrWidth-1:0] RegErrStatus = 12'h060;
localparam bit [ApbAddrWidth-1:0] RegErrInject = 12'h070;
localparam bit [ApbAddrWidth-1:0] RegErrCountCorrected = 12'h080;
localparam bit [ApbAddrWidth-1:0] RegErrCountUncorrectable = 12'h084;
localparam bit [ApbAddrWidth-1:0] RegErrCountFill = 12'h08c;
localparam bit [ApbAddrWidth-1:0] RegPartDirtyCap = 12'h104;
localparam int unsigned RegPartStride = 'h10;

class hyd_test_directed_base extends hyd_test_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
  endtask

  function int unsigned mem_port_of(addr_t a);
    return slice_of(a) / SlicesPerMem;
  endfunction

  function line_t line_of(addr_t a);
    return a[AddrWidth-1:LineOffsetWidth];
  endfunction

  task wait_started(hyd_axi_txn t);
    while (t.t_ax < 0) env.wait_cycles(1);
  endtask

  // Reads of other lines of one set. A line that has hit survives a scan of one set's
  // worth of misses under SRRIP, so we read about four times the ways.
  task evict_set(int port, int unsigned slice, int unsigned set, int unsigned first_tag,
                 int unsigned count = 64);
    hyd_axi_txn list[$];
    for (int unsigned k = 0; k < count; k++)
      list.push_back(line_read(port, addr_of(slice, set, first_tag + k)));
    wait_all(list);
  endtask
endclass

// A read miss, then another port's partial write to the line before the fill returns
class hyd_test_dr01_read_then_write extends hyd_test_directed_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(200);
    wait_ready();
    for (int s = 0; s < NumSlices; s++) begin
      for (int p = 0; p < NumReq; p++) begin
        addr_t x;
        line_data_t old;
        hyd_axi_txn r;
        hyd_axi_txn w;
        hyd_axi_txn r2;
        int q;
        q   = (p + 1) % NumReq;
        x   = addr_of(s, 300 + 2 * p + s % 2, 40 + s);
        old = env.model.baseline(line_of(x));
        r   = line_read(p, x);
        wait_started(r);
        env.wait_cycles(4);
        w = partial_write(q, x + 8, 16);
        env.wait_txn(r);
        env.wait_txn(w);
        expect_line(r, old, "read ahead of the write");
        r2 = line_read((p + 2) % NumReq, x);
        env.wait_txn(r2);
        expect_line(r2, merge_write(old, w), "read after the write");
      end
    end
  endtask
endclass

// Partial writes to lines that other misses are evicting while the write-back drains slowly
class hyd_test_dr02_write_to_evicting_line extends hyd_test_directed_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(60);
    wait_ready();
    for (int round = 0; round < 2 * NumSlices; round++) begin
      int unsigned s;
      int unsigned set;
      int m;
      hyd_axi_txn list[$];
      s   = round % NumSlices;
      set = 400 + round;
      m   = s / SlicesPerMem;

      // Every way of the set dirty
      for (int k = 0; k < Cfg.NumWays; k++) list.push_back(line_write(0, addr_of(s, set, k + 1)));
      wait_all(list);
      list.delete();

      // Misses to the set evict dirty lines into the write-back buffer, whose W beats wait
      env.mem[m].w_hold = 1;
      for (int k = 0; k < 4; k++) list.push_back(line_read(1 % NumReq, addr_of(s, set, 100 + k)));
      env.wait_cycles(20 + 10 * (round % 3));
      for (int k = 0; k < Cfg.NumWays; k++) begin
        list.push_back(partial_write(2 % NumReq, addr_of(s, set, k + 1) + 16 * (k % 4), 16));
      end
      env.wait_cycles(80);
      env.mem[m].w_hold = 0;
      env.mem[m].w_ready_percent = 30;
      wait_all(list);
      env.mem[m].w_ready_percent = 100;
      list.delete();

      // Everything back, through the model
      for (int k = 0; k < Cfg.NumWays; k++)
      list.push_back(line_read(3 % NumReq, addr_of(s, set, k + 1)));
      for (int k = 0; k < 4; k++) list.push_back(line_read(0, addr_of(s, set, 100 + k)));
      wait_all(list);
      evict_set(1 % NumReq, s, set, 200);
      list.delete();
      for (int k = 0; k < Cfg.NumWays; k++)
      list.push_back(line_read(2 % NumReq, addr_of(s, set, k + 1)));
      wait_all(list);
    end
  endtask
endclass

// A full-line write merging into an MSHR whose fill is outstanding, then MSHR reuse
class hyd_test_dr03_full_write_into_fetching_mshr extends hyd_test_directed_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(300);
    wait_ready();
    for (int s = 0; s < NumSlices; s++) begin
      addr_t x;
      hyd_axi_txn pw;
      hyd_axi_txn fw;
      hyd_axi_txn r;
      hyd_axi_txn list[$];
      x  = addr_of(s, 500 + s, 60);
      pw = partial_write(0, x + 32, 16);
      wait_started(pw);
      env.wait_cycles(10);
      fw = line_write(1 % NumReq, x);
      env.wait_txn(fw);

      // Many misses to the slice so freed MSHRs are taken again at once
      for (int k = 0; k < 48; k++) begin
        list.push_back(line_read((2 + k) % NumReq, addr_of(s, 600 + k, 70 + k)));
      end
      wait_all(list);
      env.wait_txn(pw);
      r = line_read(3 % NumReq, x);
      env.wait_txn(r);
      expect_line(r, merge_write(env.model.baseline(line_of(x)), fw),
                  "full-line write after the partial one");
      list.delete();
      for (int k = 0; k < 48; k++)
      list.push_back(line_read(k % NumReq, addr_of(s, 600 + k, 70 + k)));
      wait_all(list);
    end
  endtask
endclass

// Two written-through copies of one line in the write-back buffer, then a miss on the line
class hyd_test_dr16_youngest_copy extends hyd_test_directed_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(60);
    wait_ready();

    // A cap of zero writes every dirtying write through
    env.apb.write(RegPartDirtyCap, 0);
    for (int s = 0; s < NumSlices; s++) begin
      addr_t x;
      int m;
      line_data_t expected;
      hyd_axi_txn r;
      hyd_axi_txn w1;
      hyd_axi_txn w2;
      x = addr_of(s, 700 + s, 90);
      m = mem_port_of(x);
      r = line_read(0, x);
      env.wait_txn(r);
      env.mem[m].w_hold = 1;
      w1 = partial_write(1 % NumReq, x, 16);
      env.wait_txn(w1);
      w2 = partial_write(2 % NumReq, x + 8, 16);
      env.wait_txn(w2);
      expected = merge_write(merge_write(env.model.baseline(line_of(x)), w1), w2);
      evict_set(3 % NumReq, s, 700 + s, 120);
      r = line_read(0, x);
      env.wait_cycles(100);
      env.mem[m].w_hold = 0;
      env.wait_txn(r);
      expect_line(r, expected, "read after two written-through writes");
      env.wait_ports_idle();
      env.wait_cycles(300);
      if (env.dram.read_line(line_of(x)) != expected) begin
        tb_error($sformatf("memory line %010h after write-through differs from both writes", x));
      end
    end
  endtask
endclass

// A partial write whose fill fails, then a read while its bytes wait in the write-back buffer
class hyd_test_sr3_fill_error_partial_entry extends hyd_test_directed_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(60);
    wait_ready();
    for (int s = 0; s < NumSlices; s++) begin
      addr_t x;
      int m;
      line_data_t merged;
      hyd_axi_txn w;
      hyd_axi_txn r;
      x = addr_of(s, 800 + s, 33);
      m = mem_port_of(x);
      env.dram.inject_read_error(line_of(x), RespSlverr, 1);
      env.dram.partial_strobe_ok[line_of(x)] = 1;
      env.mem[m].w_hold = 1;
      w = partial_write(0, x + 16, 16);
      env.wait_txn(w);
      merged = merge_write(env.model.baseline(line_of(x)), w);
      env.wait_cycles(150);

      // Memory bytes merged with the written ones, or SLVERR
      r = line_read(1 % NumReq, x);
      r.allow_slverr = 1;
      env.wait_cycles(60);
      env.mem[m].w_hold = 0;
      env.wait_txn(r);
      if (r.rresp_seen[0] == RespOkay) expect_line(r, merged, "read after a failed fill");
      env.wait_ports_idle();
      env.wait_cycles(200);
      if (env.dram.read_line(line_of(x)) != merged) begin
        tb_error($sformatf("memory line %010h lacks the bytes of the write whose fill failed", x));
      end
      if (env.ctrl.irq !== 1'b1) tb_error("no interrupt after a fill error");
      r = line_read(2 % NumReq, x);
      env.wait_txn(r);
      expect_line(r, merged, "second read after a failed fill");
      env.apb.write(RegErrStatus, '1);
    end
  endtask
endclass

// Poison from memory and from an injected double-bit error, through eviction and refetch
class hyd_test_dr09_poison extends hyd_test_directed_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task poison_from_memory(int unsigned s);
    addr_t x;
    line_t l;
    hyd_axi_txn r;
    hyd_axi_txn w;
    line_data_t after;
    line_data_t expected;
    bit [WordsPerLine-1:0] poison;
    x = addr_of(s, 900 + s, 12);
    l = line_of(x);
    env.dram.poison[l] = 8'b0000_0100;
    r = line_read(0, x);
    r.expect_slverr = 1;
    env.wait_txn(r);

    // Dirty the line in another word, evict it, and look at memory
    w = partial_write(1 % NumReq, x + 40, 8);
    w.allow_slverr = 1;
    env.wait_txn(w);
    evict_set(2 % NumReq, s, 900 + s, 50);
    env.wait_ports_idle();
    env.wait_cycles(300);
    poison = env.dram.read_poison(l);
    if (!poison[2]) begin
      tb_error($sformatf("line %010h: poisoned word 2 lost its mark through eviction", x));
    end
    after = env.dram.read_line(l);
    expected = merge_write(env.model.baseline(l), w);
    if (after[5*64+:64] != expected[5*64+:64]) begin
      tb_error($sformatf("line %010h: written word 5 did not reach memory", x));
    end
    r = line_read(3 % NumReq, x);
    r.expect_slverr = 1;
    env.wait_txn(r);

    // Overwriting the whole poisoned word makes the line good again
    w = partial_write(0, x + 16, 8);
    env.wait_txn(w);
    r = line_read(1 % NumReq, x);
    env.wait_txn(r);
  endtask

  task poison_from_injection(int unsigned s);
    addr_t y;
    hyd_axi_txn r;
    hyd_axi_txn w;
    bit [WordsPerLine-1:0] poison;
    y = addr_of(s, 950 + s, 14);
    env.apb.write(RegErrInject, 32'h100 | s);
    w = line_write(0, y);
    env.wait_txn(w);
    r = line_read(1 % NumReq, y);
    r.expect_slverr = 1;
    env.wait_txn(r);
    evict_set(2 % NumReq, s, 950 + s, 50);
    env.wait_ports_idle();
    env.wait_cycles(300);
    poison = env.dram.read_poison(line_of(y));
    if (poison != 8'b0000_0001) begin
      tb_error($sformatf(
               "line %010h: memory poison bits %08b after an injected double-bit error in word 0",
               y,
               poison
               ));
    end
    r = line_read(3 % NumReq, y);
    r.expect_slverr = 1;
    env.wait_txn(r);
  endtask

  task body();
    bit [31:0] value;
    env.set_latency(60);
    wait_ready();
    for (int s = 0; s < NumSlices; s++) poison_from_memory(s);
    for (int s = 0; s < NumSlices; s++) poison_from_injection(s);
    env.apb.read(RegErrCountUncorrectable, value);
    if (value == 0) tb_error("uncorrectable error count stayed zero");
    env.apb.read(RegErrStatus, value);
    if (!value[1]) tb_error("ERR_STATUS.UNCORRECTABLE not set");
  endtask
endclass

// Two-line read whose second line misses, then a hit with another ID that passes it
class hyd_test_sr6_burst_interleave extends hyd_test_directed_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    env.set_latency(60);
    wait_ready();
    for (int p = 0; p < NumReq; p++) begin
      addr_t a;
      addr_t c;
      hyd_axi_txn list[$];
      hyd_axi_txn r1;
      hyd_axi_txn r2;
      a = fp.hot_base + 40'h2_0000 + 40'h1000 * p;
      c = a + 40'h800;
      list.push_back(line_write(p, a));
      list.push_back(line_write(p, c));
      wait_all(list);
      env.wait_cycles(50);
      r1 = line_read(p, a, 2);
      r1.id = 1;
      wait_started(r1);
      env.wait_cycles(3);
      r2 = line_read(p, c);
      r2.id = 2;
      env.wait_txn(r1);
      env.wait_txn(r2);
      if (r2.t_first_r > r1.rbeat_cycle[2]) begin
        tb_error($sformatf(
                 "port %0d: hit with id 2 waited for the missing line of id 1 (beat in cycle %0d, id 1 line 2 in %0d)",
                 p,
                 r2.t_first_r,
                 r1.rbeat_cycle[2]
                 ));
      end
      if (r2.t_first_r - r2.t_ax > MaxHitWait) begin
        tb_error($sformatf("port %0d: hit with id 2 waited %0d cycles", p, r2.t_first_r - r2.t_ax));
      end
    end
  endtask
endclass
