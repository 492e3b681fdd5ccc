// Registers at the top: reset values, access rules, and the bank map with traffic

class hyd_test_regs_base extends hyd_test_ext;
  bit watch_ready;
  bit ready_high[longint];

  function new(hyd_env e);
    super.new(e);
  endfunction

  // AWREADY or ARREADY high on any port, per cycle, while watch_ready is set
  task start_ready_watch();
    fork
      forever begin
        @(negedge env.ctrl.clk_i);
        #1.1;
        if (watch_ready) begin
          bit any;
          any = 0;
          foreach (env.req[p]) begin
            any |= (env.req[p].vif.rsp.aw_ready === 1'b1) || (env.req[p].vif.rsp.ar_ready === 1'b1);
          end
          ready_high[tb_cycle-1] = any;
        end
      end
    join_none
  endtask

  // A bank map write, with AWREADY and ARREADY checked low from three cycles into the access
  task bankmap_write(bit [31:0] value, bit expect_err, output longint access_cycle,
                     output longint done_cycle);
    bit [31:0] unused;
    bit err;
    ready_high.delete();
    watch_ready = 1;
    apb_access(1, OffBankmap, value, unused, err, access_cycle, done_cycle);
    watch_ready = 0;
    if (err !== expect_err)
      tb_error($sformatf("BANKMAP write %08h: PSLVERR %0d, expected %0d", value, err, expect_err));
    for (longint c = access_cycle + 3; c <= done_cycle; c++) begin
      if (ready_high.exists(c) && ready_high[c]) begin
        tb_error($sformatf(
                 "AWREADY or ARREADY high in cycle %0d of a bank map write (access from %0d to %0d)",
                 c,
                 access_cycle,
                 done_cycle
                 ));
        break;
      end
    end
  endtask

  function hyd_bankmap_t map_of(bit [31:0] value);
    hyd_bankmap_t m;
    for (int k = 0; k < NumBankBits; k++) begin
      m.enable[k]   = value[8*k+7];
      m.position[k] = value[8*k+:6];
    end
    return m;
  endfunction
endclass

// Reset values of the register table, every writable field, and the PSLVERR rules
class hyd_test_regs_access extends hyd_test_regs_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task expect_reset_values();
    bit [31:0] geometry0;
    geometry0 = (32'd16 << 24) | (NumMem << 16) | (NumReq << 8) | NumSlices;
    expect_reg(OffId, 32'h4859_444c, '1, "ID:");
    expect_reg(OffVersion, 32'h0001_0000, '1, "VERSION:");
    expect_reg(OffGeometry0, geometry0, '1, "GEOMETRY0:");
    expect_reg(OffGeometry1, 32'h2010_0400, '1, "GEOMETRY1:");
    expect_reg(OffBankmap, 0, '1, "BANKMAP:");
    for (int p = 0; p < NumReq; p++) expect_reg(OffDefaultPart + 4 * p, 0, '1, "DEFAULT_PART:");
    for (bit [11:0] a = OffMaintCmd; a <= OffMaintLimitHi; a += 4)
      expect_reg(a, 0, '1, "maintenance:");
    for (bit [11:0] a = OffErrStatus; a <= OffErrInject; a += 4) expect_reg(a, 0, '1, "errors:");
    for (int n = 0; n < 5; n++) expect_reg(OffErrCount + 4 * n, 0, '1, "ERR_COUNT:");
    expect_reg(OffIrqEnable, 32'h0000_1e00, '1, "IRQ_ENABLE:");
    expect_reg(OffIrqStatus, 0, '1, "IRQ_STATUS:");
    for (int p = 0; p < NumPartitions; p++) begin
      expect_reg(OffPartWays + PartStride * p, (p == 0) ? 32'hffff : 0, '1, $sformatf(
                 "PART_WAYS %0d:", p));
      expect_reg(OffPartDirtyCap + PartStride * p, CacheLines, '1, $sformatf(
                 "PART_DIRTY_CAP %0d:", p));
      expect_reg(OffPartHighWm + PartStride * p, CacheLines, '1, $sformatf("PART_HIGH_WM %0d:", p));
      expect_reg(OffPartStashLimit + PartStride * p, CacheLines, '1, $sformatf(
                 "PART_STASH_LIMIT %0d:", p));
      for (int k = 0; k < 5; k++)
      expect_reg(OffCntValid + CntStride * p + 4 * k, 0, '1, $sformatf(
                 "counter %0d of partition %0d:", k, p));
    end
    for (int n = 0; n < NumWindows; n++) begin
      expect_reg(OffCqwinBaseLo + WinStride * n, 0, '1, $sformatf("CQWIN_BASE_LO %0d:", n));
      expect_reg(OffCqwinBaseHi + WinStride * n, 0, '1, $sformatf("CQWIN_BASE_HI %0d:", n));
      expect_reg(OffCqwinCtrl + WinStride * n, 32'h600, '1, $sformatf("CQWIN_CTRL %0d:", n));
    end
  endtask

  task rw_field(bit [11:0] a, bit [31:0] mask, bit [31:0] restore);
    wr(a, 32'hffff_ffff);
    expect_reg(a, mask, '1, "all ones written:");
    wr(a, 32'h0);
    expect_reg(a, 0, '1, "zero written:");
    wr(a, restore);
  endtask

  task refused_write(bit [11:0] a, bit [31:0] value);
    bit [31:0] previous;
    rd(a, previous);
    wr(a, value, 1);
    expect_reg(a, previous, '1, "after a refused write:");
  endtask

  task body();
    bit [11:0] unmapped[$];
    hyd_axi_txn list[$];
    int unsigned slice;

    // The register port works during initialization
    env.wait_cycles(20);
    if (env.req[0].first_accept >= 0)
      tb_info("initialization had already ended at the first register read");
    expect_reset_values();
    wait_ready();
    start_monitors();

    // Writable fields
    for (int p = 0; p < NumReq; p++) rw_field(OffDefaultPart + 4 * p, 32'hf, 0);
    wr(OffMaintCmd, 32'h0000_0f22);
    expect_reg(OffMaintCmd, 32'h0000_0f22, '1, "MAINT_CMD without START:");
    wr(OffMaintCmd, 0);
    rw_field(OffMaintBaseLo, 32'hffff_ffc0, 0);
    rw_field(OffMaintBaseHi, 32'hff, 0);
    rw_field(OffMaintLimitLo, 32'hffff_ffc0, 0);
    rw_field(OffMaintLimitHi, 32'hff, 0);
    rw_field(OffIrqEnable, 32'h1f07, 32'h1e00);
    rw_field(OffPartWays + PartStride * 5, 32'hffff_ffff, 0);
    rw_field(OffPartDirtyCap + PartStride * 5, 32'hf_ffff, CacheLines);
    rw_field(OffPartHighWm + PartStride * 5, 32'hf_ffff, CacheLines);
    rw_field(OffPartStashLimit + PartStride * 5, 32'hf_ffff, CacheLines);
    rw_field(OffCqwinBaseLo + WinStride * 7, 32'hffff_ffc0, 0);
    rw_field(OffCqwinBaseHi + WinStride * 7, 32'hff, 0);
    wr(OffCqwinCtrl + WinStride * 7, 32'h1f0f_1400);
    expect_reg(OffCqwinCtrl + WinStride * 7, 32'h1f0f_1400, '1, "CQWIN_CTRL:");
    wr(OffCqwinCtrl + WinStride * 7, 32'h600);
    wr(OffBankmap, 32'h3f3f_3f3f);
    expect_reg(OffBankmap, 32'h3f3f_3f3f, '1, "BANKMAP with every bit disabled:");
    wr(OffBankmap, 0);

    // PSTRB picks the bytes written
    wr(OffPartWays + PartStride * 6, 32'haabb_ccdd, 0, 4'b0001);
    expect_reg(OffPartWays + PartStride * 6, 32'h0000_00dd, '1,
               "PART_WAYS after a one-byte write:");
    wr(OffPartWays + PartStride * 6, 32'h1122_3344, 0, 4'b1100);
    expect_reg(OffPartWays + PartStride * 6, 32'h1122_00dd, '1,
               "PART_WAYS after a two-byte write:");
    wr(OffPartWays + PartStride * 6, 0);

    // Write-one-to-clear and write-to-clear registers take writes
    wr(OffErrStatus, 32'h1f);
    wr(OffErrLogInfo, 32'h1);
    wr(OffErrCount, 0);
    wr(OffIrqStatus, 32'h1f07);
    wr(OffCntReadHit, 0);
    wr(OffCntReadMiss + CntStride * 15, 0);

    // Read-only registers refuse writes
    refused_write(OffId, 0);
    refused_write(OffVersion, 0);
    refused_write(OffGeometry0, 0);
    refused_write(OffGeometry1, 0);
    refused_write(OffMaintStatus, 32'hf);
    refused_write(OffErrLogAddrLo, 32'hffff_ffc0);
    refused_write(OffErrLogAddrHi, 32'hff);
    refused_write(OffCntValid, 1);
    refused_write(OffCntDirty + CntStride * 3, 1);
    refused_write(OffCntStash + CntStride * 15, 1);

    // Values the specification refuses
    refused_write(OffBankmap, 32'h0000_008b);
    refused_write(OffBankmap, 32'h0000_a800);
    refused_write(OffBankmap, 32'h00a8_0000);
    refused_write(OffMaintCmd, 32'h0000_0003);
    refused_write(OffMaintCmd, 32'h0000_0030);
    refused_write(OffCqwinCtrl + WinStride * 9, 32'h0000_0500);
    refused_write(OffCqwinCtrl + WinStride * 9, 32'h0000_1500);
    wr(OffCqwinBaseLo + WinStride * 9, 32'h0000_0040);
    refused_write(OffCqwinCtrl + WinStride * 9, 32'h0000_0c01);
    wr(OffCqwinBaseLo + WinStride * 9, 32'h0000_0000);
    for (int s = NumSlices; s < MaxSlices; s++) refused_write(OffErrInject, s);

    // Unmapped addresses answer PSLVERR on reads and writes
    unmapped = '{
        12'h014,
        12'h01c,
        12'h030,
        12'h03c,
        12'h058,
        12'h05c,
        12'h074,
        12'h094,
        12'h09c,
        12'h0a8,
        12'h0fc,
        12'h20c,
        12'h3fc,
        12'h414,
        12'h5fc,
        12'h600,
        12'h7fc,
        12'hffc
    };
    for (int p = NumReq; p < MaxReqPorts; p++) unmapped.push_back(OffDefaultPart + 4 * p);
    foreach (unmapped[i]) begin
      bit [31:0] v;
      rd(unmapped[i], v, 1);
      wr(unmapped[i], 32'h1, 1);
    end

    // An armed single-bit injection is used up by the next full-line write and corrected
    slice = NumSlices - 1;
    wr(OffErrInject, 32'h100 | slice);
    expect_reg(OffErrInject, 32'h100 | slice, 32'h113, "ERR_INJECT:");
    wr(OffErrInject, slice);
    expect_reg(OffErrInject, slice, 32'h113, "ERR_INJECT:");
    list.push_back(wr_line(0, addr_of(slice, 77, 3)));
    wait_all(list);
    list.push_back(rd_line(1 % NumReq, addr_of(slice, 77, 3)));
    wait_all(list);
    clear_errors();

    // The block still works
    random_traffic(600, 25);
    expect_reset_values_after_traffic();
    finish_checks();
  endtask

  task expect_reset_values_after_traffic();
    expect_reg(OffBankmap, 0, '1, "BANKMAP after traffic:");
    expect_reg(OffPartWays, 32'hffff, '1, "PART_WAYS 0 after traffic:");
  endtask
endclass

// A bank map write on a cache with a valid line is refused; traffic keeps the old hash
class hyd_test_bankmap_reject extends hyd_test_regs_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn w;
    longint a;
    longint d;
    wait_ready();
    start_monitors();
    start_ready_watch();
    w = wr_line(0, addr_of(0, 10, 1));
    env.wait_txn(w);
    fork
      random_traffic(600, 30);
      begin
        env.wait_cycles(200);
        bankmap_write(32'h9190_8e8d, 1, a, d);
        tb_info($sformatf("refused bank map write took %0d cycles", d - a));
      end
    join
    expect_reg(OffBankmap, 0, '1, "BANKMAP after a refused write:");

    // A position below 12 is refused at once, without the drain
    bankmap_write(32'h0000_008b, 1, a, d);
    if (d - a > 2)
      tb_error($sformatf("a bank map write with a bad position took %0d cycles", d - a));
    random_traffic(1000, 30);
    finish_checks();
  endtask
endclass

// A bank map write between the beats of a write burst, on an empty and a non-empty cache
class hyd_test_dr11_bankmap_mid_burst extends hyd_test_regs_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task one_case(bit [31:0] value, bit expect_err, addr_t burst_addr);
    hyd_axi_txn t;
    bit done;
    longint a;
    longint d;

    // Four lines of an uncached partition, so the burst leaves the cache as it was
    t = new();
    t.make_line(1, burst_addr, 4);
    t.user = part_user(5);
    env.req[0].push(t);
    while (t.t_first_w < 0) env.wait_cycles(1);
    env.req[0].w_valid_percent = 0;
    env.wait_cycles(2);
    if (t.t_wlast >= 0) tb_error("the write burst was not held between its beats");
    done = 0;
    fork
      begin
        bankmap_write(value, expect_err, a, d);
        done = 1;
      end
    join_none
    env.wait_cycles(40);
    if (done) tb_error("the bank map write ended while a write burst was half received");
    env.req[0].w_valid_percent = 100;
    while (!done) env.wait_cycles(1);
    env.wait_txn(t);
    if (t.t_b > d + 1 && t.t_wlast > d)
      tb_error("the write burst finished only after the bank map write");
    tb_info($sformatf(
            "bank map write %08h: %s after %0d cycles",
            value,
            expect_err ? "refused" : "accepted",
            d - a
            ));
  endtask

  task body();
    hyd_axi_txn w;
    addr_t burst;
    wait_ready();
    start_monitors();
    start_ready_watch();
    burst = 40'h00_3000_0000;

    // Empty cache: accepted
    one_case(32'h9190_8e8d, 0, burst);
    tb_bankmap = map_of(32'h9190_8e8d);
    expect_reg(OffBankmap, 32'h9190_8e8d, '1, "BANKMAP after an accepted write:");
    quiesce();
    for (int i = 0; i < 4; i++) begin
      if (!memory_matches(line_of(burst + 64 * i)))
        tb_error($sformatf("line %0d of the uncached burst is not in memory", i));
    end

    // One valid line: refused
    w = wr_line(1 % NumReq, addr_of(0, 20, 2));
    env.wait_txn(w);
    one_case(32'h0, 1, burst + 40'h1000);
    expect_reg(OffBankmap, 32'h9190_8e8d, '1, "BANKMAP after a refused write:");
    random_traffic(800, 25);
    finish_checks();
  endtask
endclass

// hyd_bankmap(bits = {13, 14, 16, 17}) and another map, with traffic checked against the hash
class hyd_test_hash_placement extends hyd_test_regs_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  // The fold of the specification, written out again from its table
  function addr_t spec_hash(addr_t a, int unsigned pos[4], bit [3:0] en);
    bit [5:0] rows[4];
    bit [5:0] fold;
    addr_t h;
    rows = '{6'b001001, 6'b010010, 6'b100101, 6'b011010};
    fold = 0;
    for (int k = 0; k < 4; k++) if (en[k] && a[pos[k]]) fold ^= rows[k];
    h = a;
    h[11:6] = a[11:6] ^ fold;
    return h;
  endfunction

  task check_map(bit [31:0] value, int unsigned pos[4], bit [3:0] en);
    hyd_axi_txn list[$];
    addr_t tries[$];
    int unsigned bad;
    tb_bankmap = map_of(value);

    // The testbench's hash agrees with the specification's table
    bad = 0;
    for (int i = 0; i < 2000; i++) begin
      addr_t a;
      addr_t h;
      a = {$urandom, $urandom} & 40'hff_ffff_ffc0;
      h = spec_hash(a, pos, en);
      if (line_hash(a[AddrWidth-1:LineOffsetWidth], tb_bankmap) != h[AddrWidth-1:LineOffsetWidth])
        bad++;
      if (spec_hash(h, pos, en) != a) bad++;
    end
    if (bad != 0)
      tb_error($sformatf("%0d addresses hash differently from the specification's table", bad));

    // Misses over every combination of the bank bits land where the hash puts them
    for (int i = 0; i < 64; i++) begin
      addr_t a;
      a = 40'h8_4000_0000 + addr_t'(i * 64);
      for (int k = 0; k < 4; k++) if (i & (1 << k)) a[pos[k]] = 1'b1;
      tries.push_back(a);
    end
    foreach (tries[i]) list.push_back(rd_line(i % NumReq, tries[i]));
    wait_all(list);
    foreach (tries[i]) begin
      if (!env.dram.last_ar.exists(line_of(tries[i])))
        tb_error($sformatf("no fill read of %010h", tries[i]));
    end
    list.delete();
    foreach (tries[i]) list.push_back(wr_bytes((i + 1) % NumReq, tries[i] + 8, 8));
    wait_all(list);
    list.delete();
    foreach (tries[i]) list.push_back(rd_line((i + 2) % NumReq, tries[i]));
    wait_all(list);
    foreach (list[i])
      if (!was_hit(list[i]))
        tb_error($sformatf("line %010h missed after it was written", tries[i]));
    random_traffic(1500, 30);
    quiesce();
  endtask

  task body();
    addr_t ex;
    addr_t h;
    int unsigned pos[4];
    longint a;
    longint d;
    wait_ready();
    start_monitors();
    start_ready_watch();

    // The worked example of the specification
    pos = '{13, 14, 16, 17};
    ex  = 40'h8_4003_6a40;
    h   = spec_hash(ex, pos, 4'hf);
    if (h != 40'h8_4003_6340) tb_error($sformatf("example hashes to %010h", h));
    if (NumSlices == 4) begin
      if (h[7:6] != 1 || h[17:8] != 10'h363 || h[39:18] != 22'h21000)
        tb_error("example fields differ from the specification (array)");
    end else begin
      if (h[6] != 1 || h[16:7] != 10'h2c6 || h[39:17] != 23'h42001)
        tb_error("example fields differ from the specification (edge)");
    end

    bankmap_write(32'h9190_8e8d, 0, a, d);
    check_map(32'h9190_8e8d, pos, 4'hf);

    // Empty the cache, then a map with two bits enabled
    maint(OpCleanInv);
    quiesce();
    pos = '{12, 20, 30, 39};
    bankmap_write(32'h279e_148c, 0, a, d);
    expect_reg(OffBankmap, 32'h279e_148c, '1, "BANKMAP:");
    check_map(32'h279e_148c, pos, 4'b0101);
    finish_checks();
  endtask
endclass

// Tests of the partition, flush, stash, error and register groups by +TEST= name
function automatic hyd_test_base create_part_test(string name, hyd_env env);
  hyd_test_partition_ways t_partition_ways;
  hyd_test_way_mask_shrink t_way_mask_shrink;
  hyd_test_dr06_small_caps t_dr06_small_caps;
  hyd_test_cap_reject t_cap_reject;
  hyd_test_high_watermark t_high_watermark;
  hyd_test_flush_all_dirty t_flush_all_dirty;
  hyd_test_dr07_flush_at_cap t_dr07_flush_at_cap;
  hyd_test_dr08_flush_partial_misses t_dr08_flush_partial_misses;
  hyd_test_dr08_flush_with_writes t_dr08_flush_with_writes;
  hyd_test_sr1_flush_done_pending_write t_sr1_flush_done_pending_write;
  hyd_test_sr4_flush_inflight_dirty t_sr4_flush_inflight_dirty;
  hyd_test_sr5_clean_inv_outstanding_miss t_sr5_clean_inv_outstanding_miss;
  hyd_test_maint_scopes t_maint_scopes;
  hyd_test_power_fail_flush t_power_fail_flush;
  hyd_test_sr2_power_fail_under_writes t_sr2_power_fail_under_writes;
  hyd_test_reset_mid_flush t_reset_mid_flush;
  hyd_test_flush_target t_flush_target;
  hyd_test_dr14_flush_packed t_dr14_flush_packed;
  hyd_test_window_ack_latency t_window_ack_latency;
  hyd_test_event_pulse t_event_pulse;
  hyd_test_event_merge t_event_merge;
  hyd_test_dr15_cq_zeroing t_dr15_cq_zeroing;
  hyd_test_dr10_fill_error_window t_dr10_fill_error_window;
  hyd_test_window_rules t_window_rules;
  hyd_test_cq_hit_rate t_cq_hit_rate;
  hyd_test_cq_hit_rate_short t_cq_hit_rate_short;
  hyd_test_err_single_bit t_err_single_bit;
  hyd_test_err_double_bit t_err_double_bit;
  hyd_test_err_tag_parity t_err_tag_parity;
  hyd_test_err_mem_resp t_err_mem_resp;
  hyd_test_dr09_poison_maint t_dr09_poison_maint;
  hyd_test_regs_access t_regs_access;
  hyd_test_bankmap_reject t_bankmap_reject;
  hyd_test_dr11_bankmap_mid_burst t_dr11_bankmap_mid_burst;
  hyd_test_hash_placement t_hash_placement;
  case (name)
    "partition_ways": begin
      t_partition_ways = new(env);
      return t_partition_ways;
    end
    "way_mask_shrink": begin
      t_way_mask_shrink = new(env);
      return t_way_mask_shrink;
    end
    "dr06_small_caps": begin
      t_dr06_small_caps = new(env);
      return t_dr06_small_caps;
    end
    "cap_reject": begin
      t_cap_reject = new(env);
      return t_cap_reject;
    end
    "high_watermark": begin
      t_high_watermark = new(env);
      return t_high_watermark;
    end
    "flush_all_dirty": begin
      t_flush_all_dirty = new(env);
      return t_flush_all_dirty;
    end
    "dr07_flush_at_cap": begin
      t_dr07_flush_at_cap = new(env);
      return t_dr07_flush_at_cap;
    end
    "dr08_flush_partial_misses": begin
      t_dr08_flush_partial_misses = new(env);
      return t_dr08_flush_partial_misses;
    end
    "dr08_flush_with_writes": begin
      t_dr08_flush_with_writes = new(env);
      return t_dr08_flush_with_writes;
    end
    "sr1_flush_done_pending_write": begin
      t_sr1_flush_done_pending_write = new(env);
      return t_sr1_flush_done_pending_write;
    end
    "sr4_flush_inflight_dirty": begin
      t_sr4_flush_inflight_dirty = new(env);
      return t_sr4_flush_inflight_dirty;
    end
    "sr5_clean_inv_outstanding_miss": begin
      t_sr5_clean_inv_outstanding_miss = new(env);
      return t_sr5_clean_inv_outstanding_miss;
    end
    "maint_scopes": begin
      t_maint_scopes = new(env);
      return t_maint_scopes;
    end
    "power_fail_flush": begin
      t_power_fail_flush = new(env);
      return t_power_fail_flush;
    end
    "sr2_power_fail_under_writes": begin
      t_sr2_power_fail_under_writes = new(env);
      return t_sr2_power_fail_under_writes;
    end
    "reset_mid_flush": begin
      t_reset_mid_flush = new(env);
      return t_reset_mid_flush;
    end
    "flush_target": begin
      t_flush_target = new(env);
      return t_flush_target;
    end
    "dr14_flush_packed": begin
      t_dr14_flush_packed = new(env);
      return t_dr14_flush_packed;
    end
    "window_ack_latency": begin
      t_window_ack_latency = new(env);
      return t_window_ack_latency;
    end
    "event_pulse": begin
      t_event_pulse = new(env);
      return t_event_pulse;
    end
    "event_merge": begin
      t_event_merge = new(env);
      return t_event_merge;
    end
    "dr15_cq_zeroing": begin
      t_dr15_cq_zeroing = new(env);
      return t_dr15_cq_zeroing;
    end
    "dr10_fill_error_window": begin
      t_dr10_fill_error_window = new(env);
      return t_dr10_fill_error_window;
    end
    "window_rules": begin
      t_window_rules = new(env);
      return t_window_rules;
    end
    "cq_hit_rate": begin
      t_cq_hit_rate = new(env);
      return t_cq_hit_rate;
    end
    "cq_hit_rate_short": begin
      t_cq_hit_rate_short = new(env);
      return t_cq_hit_rate_short;
    end
    "err_single_bit": begin
      t_err_single_bit = new(env);
      return t_err_single_bit;
    end
    "err_double_bit": begin
      t_err_double_bit = new(env);
      return t_err_double_bit;
    end
    "err_tag_parity": begin
      t_err_tag_parity = new(env);
      return t_err_tag_parity;
    end
    "err_mem_resp": begin
      t_err_mem_resp = new(env);
      return t_err_mem_resp;
    end
    "dr09_poison_maint": begin
      t_dr09_poison_maint = new(env);
      return t_dr09_poison_maint;
    end
    "regs_access": begin
      t_regs_access = new(env);
      return t_regs_access;
    end
    "bankmap_reject": begin
      t_bankmap_reject = new(env);
      return t_bankmap_reject;
    end
    "dr11_bankmap_mid_burst": begin
      t_dr11_bankmap_mid_burst = new(env);
      return t_dr11_bankmap_mid_burst;
    end
    "hash_placement": begin
      t_hash_placement = new(env);
      return t_hash_placement;
    end
    default: return create_model_test(name, env);
  endcase
endfunction
