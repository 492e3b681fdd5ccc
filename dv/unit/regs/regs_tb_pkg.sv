// Register regmap reader, APB driver and test cases of the reg_name block testbench
package regs_tb_pkg;

  import hyd_pkg::*;

`ifdef HYD_BUILD_EDGE
  localparam hyd_cfg_t Cfg = HydEdgeCfg;
`else
  localparam hyd_cfg_t Cfg = HydArrayCfg;
`endif

  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned NumMemPorts = Cfg.NumMemPorts;
  localparam int unsigned SliceShift = $clog2(Cfg.NumSlices);

  typedef virtual regs_tb_if #(.Cfg(Cfg)) regs_vif_t;

  // One row of the reg_name regmap
  class reg_field;
    string group;
    string reg_name;
    string name;
    string access;
    string reset;
    string reset_first;
    string values;
    int unsigned offset;
    int unsigned count;
    int unsigned stride;
    int unsigned msb;
    int unsigned lsb;

    function bit [31:0] mask();
      bit [63:0] ones;
      ones = (64'd1 << (msb - lsb + 1)) - 64'd1;
      return 32'(ones << lsb);
    endfunction
  endclass

  // The reg_name regmap, read from the same CSV file that the generator reads
  class reg_table;
    reg_field fields[$];
    string registers[$];

    static function int unsigned number(string text);
      if (text.len() > 2 && (text.substr(0, 1) == "0x")) begin
        return text.substr(2, text.len() - 1).atohex();
      end
      return text.atoi();
    endfunction

    static function void split(string line, ref string cells[$]);
      string item_text;
      bit quoted;
      cells.delete();
      item_text = "";
      quoted = 1'b0;
      for (int i = 0; i < line.len(); i++) begin
        byte c;
        c = line[i];
        if (quoted) begin
          if (c == "\"") begin
            if ((i + 1 < line.len()) && (line[i+1] == "\"")) begin
              item_text = {item_text, "\""};
              i++;
            end else begin
              quoted = 1'b0;
            end
          end else begin
            item_text = $sformatf("%s%c", item_text, c);
          end
        end else if (c == "\"") begin
          quoted = 1'b1;
        end else if (c == ",") begin
          cells.push_back(item_text);
          item_text = "";
        end else if ((c != "\n") && (c != 8'd13)) begin
          item_text = $sformatf("%s%c", item_text, c);
        end
      end
      cells.push_back(item_text);
    endfunction

    function bit load(string path);
      int fd;
      string line;
      string cells[$];
      bit header;
      fd = $fopen(path, "r");
      if (fd == 0) begin
        $display("cannot open the reg_name regmap %s", path);
        return 1'b0;
      end
      header = 1'b1;
      while ($fgets(
          line, fd
      ) > 0) begin
        reg_field field;
        int colon;
        string bits;
        if (header) begin
          header = 1'b0;
          continue;
        end
        split(line, cells);
        if (cells.size() < 12) continue;
        field = new();
        field.group = cells[0];
        field.reg_name = cells[1];
        field.offset = number(cells[2]);
        field.count = number(cells[3]);
        field.stride = number(cells[4]);
        field.name = cells[5];
        bits = cells[6];
        colon = -1;
        for (int i = 0; i < bits.len(); i++) begin
          if (bits[i] == ":") colon = i;
        end
        if (colon < 0) begin
          field.msb = bits.atoi();
          field.lsb = field.msb;
        end else begin
          field.msb = bits.substr(0, colon - 1).atoi();
          field.lsb = bits.substr(colon + 1, bits.len() - 1).atoi();
        end
        field.access = cells[7];
        field.reset = cells[8];
        field.reset_first = cells[9];
        field.values = cells[10];
        fields.push_back(field);
        if ((registers.size() == 0) || (registers[$] != field.reg_name)) begin
          registers.push_back(field.reg_name);
        end
      end
      $fclose(fd);
      return fields.size() > 0;
    endfunction

    // Build-dependent reset values named in the regmap
    static function int unsigned symbol(string text);
      case (text)
        "slices": return Cfg.NumSlices;
        "req_ports": return Cfg.NumReqPorts;
        "mem_ports": return Cfg.NumMemPorts;
        "ways": return Cfg.NumWays;
        "sets": return Cfg.SetsPerSlice;
        "lines": return Cfg.NumSlices * Cfg.SetsPerSlice * Cfg.NumWays;
        default: return number(text);
      endcase
    endfunction

    function reg_field first(string reg_name);
      foreach (fields[i]) begin
        if (fields[i].reg_name == reg_name) return fields[i];
      end
      $fatal(1, "reg_name %s is not in the regmap", reg_name);
      return null;
    endfunction

    function reg_field find(string reg_name, string name);
      foreach (fields[i]) begin
        if ((fields[i].reg_name == reg_name) && (fields[i].name == name)) return fields[i];
      end
      $fatal(1, "field %s.%s is not in the regmap", reg_name, name);
      return null;
    endfunction

    function int unsigned count(string reg_name);
      return first(reg_name).count;
    endfunction

    function int unsigned address(string reg_name, int unsigned index);
      reg_field field;
      field = first(reg_name);
      return field.offset + index * field.stride;
    endfunction

    // The default partition registers exist only for the build's ports
    function bit mapped(string reg_name, int unsigned index);
      if (reg_name == "DEFAULT_PART") return index < Cfg.NumReqPorts;
      return index < count(reg_name);
    endfunction

    function bit [31:0] access_mask(string reg_name, string access);
      bit [31:0] mask;
      mask = '0;
      foreach (fields[i]) begin
        if ((fields[i].reg_name == reg_name) && (fields[i].access == access)) begin
          mask |= fields[i].mask();
        end
      end
      return mask;
    endfunction

    function bit read_only(string reg_name);
      foreach (fields[i]) begin
        if ((fields[i].reg_name == reg_name) && (fields[i].access != "RO")) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Value read after reset; write-only fields read as 0
    function bit [31:0] reset_word(string reg_name, int unsigned index);
      bit [31:0] word;
      word = '0;
      foreach (fields[i]) begin
        if ((fields[i].reg_name == reg_name) && (fields[i].access != "WO")) begin
          string text;
          text = ((index == 0) && (fields[i].reset_first != "")) ? fields[i].reset_first :
              fields[i].reset;
          word |= (32'(symbol(text)) << fields[i].lsb) & fields[i].mask();
        end
      end
      return word;
    endfunction

    function bit [31:0] put(string reg_name, string name, bit [31:0] word, int unsigned value);
      reg_field field;
      field = find(reg_name, name);
      return (word & ~field.mask()) | ((32'(value) << field.lsb) & field.mask());
    endfunction

    function int unsigned get(string reg_name, string name, bit [31:0] word);
      reg_field field;
      field = find(reg_name, name);
      return int'((word & field.mask()) >> field.lsb);
    endfunction

    function int unsigned value(string reg_name, string name, string label);
      reg_field field;
      string items[$];
      field = find(reg_name, name);
      items.delete();
      begin
        string item;
        item = "";
        for (int i = 0; i <= field.values.len(); i++) begin
          if ((i == field.values.len()) || (field.values[i] == " ")) begin
            if (item != "") items.push_back(item);
            item = "";
          end else begin
            item = $sformatf("%s%c", item, field.values[i]);
          end
        end
      end
      foreach (items[i]) begin
        for (int j = 0; j < items[i].len(); j++) begin
          if ((items[i][j] == "=") && (items[i].substr(0, j - 1) == label)) begin
            return number(items[i].substr(j + 1, items[i].len() - 1));
          end
        end
      end
      $fatal(1, "value %s of %s.%s is not in the regmap", label, reg_name, name);
      return 0;
    endfunction
  endclass

  // APB requester
  class apb_driver;
    regs_vif_t   vif;
    int unsigned timeout;

    function new(regs_vif_t vif);
      this.vif = vif;
      this.timeout = 1000;
    endfunction

    task automatic idle_bus();
      vif.apb_req.psel = 1'b0;
      vif.apb_req.penable = 1'b0;
      vif.apb_req.pwrite = 1'b0;
      vif.apb_req.paddr = '0;
      vif.apb_req.pwdata = '0;
      vif.apb_req.pstrb = '0;
      vif.apb_req.pprot = '0;
    endtask

    task automatic transfer(input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                            input bit [3:0] strb, output bit [31:0] rdata, output bit err,
                            output int unsigned cycles);
      @(negedge vif.clk);
      vif.apb_req.psel = 1'b1;
      vif.apb_req.penable = 1'b0;
      vif.apb_req.pwrite = write;
      vif.apb_req.paddr = addr;
      vif.apb_req.pwdata = write ? wdata : '0;
      vif.apb_req.pstrb = write ? strb : '0;
      @(negedge vif.clk);
      vif.apb_req.penable = 1'b1;
      cycles = 1;
      forever begin
        @(posedge vif.clk);
        if (vif.apb_rsp.pready) break;
        cycles++;
        if (cycles > timeout) $fatal(1, "APB transfer to 0x%03x got no PREADY", addr);
      end
      rdata = vif.apb_rsp.prdata;
      err   = vif.apb_rsp.pslverr;
      @(negedge vif.clk);
      idle_bus();
    endtask

    task automatic write(input bit [11:0] addr, input bit [31:0] data, output bit err,
                         input bit [3:0] strb = 4'hf);
      bit [31:0] unused;
      int unsigned cycles;
      transfer(1'b1, addr, data, strb, unused, err, cycles);
    endtask

    task automatic read(input bit [11:0] addr, output bit [31:0] data, output bit err);
      int unsigned cycles;
      transfer(1'b0, addr, '0, '0, data, err, cycles);
    endtask
  endclass

  // Test cases
  class regs_test;
    regs_vif_t vif;
    apb_driver apb;
    reg_table regmap;
    bit [31:0] model[int unsigned];
    int unsigned case_failures;
    int unsigned passed;
    int unsigned failed;

    function new(regs_vif_t vif, reg_table regmap);
      this.vif = vif;
      this.regmap = regmap;
      this.apb = new(vif);
    endfunction

    function void check(bit ok, string what);
      if (!ok) begin
        case_failures++;
        $display("  check failed: %s", what);
      end
    endfunction

    function void finish_case(string name);
      if (case_failures == 0) begin
        passed++;
        $display("PASS %s", name);
      end else begin
        failed++;
        $display("FAIL %s (%0d checks)", name, case_failures);
      end
      case_failures = 0;
    endfunction

    task automatic cycles(int unsigned n);
      repeat (n) @(negedge vif.clk);
    endtask

    function int unsigned addr(string reg_name, int unsigned index = 0);
      return regmap.address(reg_name, index);
    endfunction

    task automatic write_ok(string reg_name, int unsigned index, bit [31:0] data);
      bit err;
      apb.write(12'(addr(reg_name, index)), data, err);
      check(!err, $sformatf("write 0x%08x to %s %0d answered PSLVERR", data, reg_name, index));
    endtask

    task automatic write_err(string reg_name, int unsigned index, bit [31:0] data);
      bit err;
      apb.write(12'(addr(reg_name, index)), data, err);
      check(err, $sformatf("write 0x%08x to %s %0d was accepted", data, reg_name, index));
    endtask

    task automatic read_expect(string reg_name, int unsigned index, bit [31:0] expected);
      bit [31:0] data;
      bit err;
      apb.read(12'(addr(reg_name, index)), data, err);
      check(!err, $sformatf("read of %s %0d answered PSLVERR", reg_name, index));
      check(data == expected, $sformatf(
            "%s %0d reads 0x%08x, expected 0x%08x", reg_name, index, data, expected));
    endtask

    task automatic read_value(string reg_name, int unsigned index, output bit [31:0] data);
      bit err;
      apb.read(12'(addr(reg_name, index)), data, err);
      check(!err, $sformatf("read of %s %0d answered PSLVERR", reg_name, index));
    endtask

    // Quiet slices: initialized, idle, empty, no counts and no events
    task automatic quiet();
      for (int unsigned s = 0; s < NumSlices; s++) begin
        vif.slice_status[s] = '0;
        vif.slice_status[s].init_done = 1'b1;
        vif.slice_status[s].idle = 1'b1;
        vif.slice_status[s].empty = 1'b1;
      end
      vif.mem_err = '0;
      vif.idle = 1'b1;
      vif.power_fail = 1'b0;
    endtask

    // A slice reports events of one cycle: counts per kind and its first event
    function automatic void slice_errors(int unsigned slice, hyd_err_event_t first,
                                         int unsigned counts[5]);
      vif.slice_status[slice].err = first;
      for (int unsigned k = 0; k < 5; k++) begin
        vif.slice_status[slice].err_count[k] = SliceErrCountWidth'(counts[k]);
      end
    endfunction

    function automatic void slice_event(int unsigned slice, hyd_err_event_t first);
      int unsigned counts[5];
      counts = '{default: 0};
      if (first.valid) counts[int'(first.kind)-1] = 1;
      slice_errors(slice, first, counts);
    endfunction

    function automatic void slices_silent();
      int unsigned counts[5];
      counts = '{default: 0};
      for (int unsigned s = 0; s < NumSlices; s++) slice_errors(s, '0, counts);
    endfunction

    function void reset_model();
      model.delete();
      foreach (regmap.registers[r]) begin
        string reg_name;
        reg_name = regmap.registers[r];
        for (int unsigned i = 0; i < regmap.count(reg_name); i++) begin
          if (regmap.mapped(reg_name, i)) model[addr(reg_name, i)] = regmap.reset_word(reg_name, i);
        end
      end
    endfunction

    // A random value that every write rule of the specification accepts
    function bit [31:0] legal(string reg_name, bit [31:0] value);
      if (reg_name == "BANKMAP") begin
        for (int unsigned k = 0; k < NumBankBits; k++) begin
          if (regmap.get(reg_name, $sformatf("EN%0d", k), value) != 0) begin
            value = regmap.put(reg_name, $sformatf("POS%0d", k), value, 12 + $urandom_range(27));
          end
        end
      end
      if (reg_name == "MAINT_CMD") begin
        value = regmap.put(reg_name, "OP", value, $urandom_range(2));
        value = regmap.put(reg_name, "SCOPE", value, $urandom_range(2));
        value = regmap.put(reg_name, "START", value, 0);
      end
      if (reg_name == "ERR_INJECT") begin
        value = regmap.put(reg_name, "SLICE", value, $urandom_range(NumSlices - 1));
      end
      if (reg_name == "CQWIN_CTRL") begin
        value = regmap.put(reg_name, "EN", value, 0);
        value = regmap.put(reg_name, "SIZE_LOG2", value, 6 + $urandom_range(14));
      end
      return value;
    endfunction

    // Configuration outputs against the reg_name model
    task automatic check_cfg();
      hyd_reg_cfg_t cfg;
      bit [31:0] word;
      cfg = vif.reg_cfg;
      for (int unsigned p = 0; p < NumPartitions; p++) begin
        word = model[addr("PART_WAYS", p)];
        check(cfg.part[p].way_mask == 16'(regmap.get("PART_WAYS", "WAYS", word)), $sformatf(
              "partition %0d way mask output", p));
        check(cfg.part[p].stash_mask == 16'(regmap.get("PART_WAYS", "STASH_WAYS", word)), $sformatf(
              "partition %0d stash mask output", p));
        word = model[addr("PART_DIRTY_CAP", p)];
        check(cfg.part[p].dirty_cap == 20'(regmap.get("PART_DIRTY_CAP", "LINES", word)), $sformatf(
              "partition %0d dirty cap output", p));
        word = model[addr("PART_HIGH_WM", p)];
        check(cfg.part[p].high_watermark == 20'(regmap.get("PART_HIGH_WM", "LINES", word)),
              $sformatf("partition %0d high watermark output", p));
        word = model[addr("PART_STASH_LIMIT", p)];
        check(cfg.part[p].stash_limit == 20'(regmap.get("PART_STASH_LIMIT", "LINES", word)),
              $sformatf("partition %0d stash limit output", p));
      end
      for (int unsigned w = 0; w < NumWindows; w++) begin
        bit [39:0] base;
        base = {
          8'(regmap.get("CQWIN_BASE_HI", "ADDR", model[addr("CQWIN_BASE_HI", w)])),
          32'(model[addr("CQWIN_BASE_LO", w)] & regmap.find("CQWIN_BASE_LO", "ADDR").mask())
        };
        word = model[addr("CQWIN_CTRL", w)];
        check(cfg.window[w].base == base[39:6], $sformatf("window %0d base output", w));
        check(cfg.window[w].enable == 1'(regmap.get("CQWIN_CTRL", "EN", word)), $sformatf(
              "window %0d enable output", w));
        check(cfg.window[w].size_log2 == 5'(regmap.get("CQWIN_CTRL", "SIZE_LOG2", word)), $sformatf(
              "window %0d size output", w));
        check(cfg.window[w].part == 4'(regmap.get("CQWIN_CTRL", "PART", word)), $sformatf(
              "window %0d partition output", w));
        check(cfg.window[w].event_id == 5'(regmap.get("CQWIN_CTRL", "EVENT", word)), $sformatf(
              "window %0d event output", w));
      end
      for (int unsigned i = 0; i < Cfg.NumReqPorts; i++) begin
        check(cfg.default_part[i] == 4'(regmap.get(
              "DEFAULT_PART", "PART", model[addr("DEFAULT_PART", i)])), $sformatf(
              "default partition %0d output", i));
      end
      word = model[addr("BANKMAP")];
      for (int unsigned k = 0; k < NumBankBits; k++) begin
        check(cfg.bankmap.enable[k] == 1'(regmap.get("BANKMAP", $sformatf("EN%0d", k), word)),
              $sformatf("bank bit %0d enable output", k));
        check(cfg.bankmap.position[k] == 6'(regmap.get("BANKMAP", $sformatf("POS%0d", k), word)),
              $sformatf("bank bit %0d position output", k));
      end
      word = model[addr("MAINT_CMD")];
      check(cfg.maint.op == hyd_maint_op_e'(regmap.get("MAINT_CMD", "OP", word)),
            "maint op output");
      check(cfg.maint.scope == hyd_maint_scope_e'(regmap.get("MAINT_CMD", "SCOPE", word)),
            "maint scope output");
      check(cfg.maint.part == 4'(regmap.get("MAINT_CMD", "PART", word)), "maint partition output");
      check(cfg.maint.range_base == {8'(model[addr("MAINT_BASE_HI")]), 26'(model[addr(
            "MAINT_BASE_LO")] >> 6)}, "maint range base output");
      check(cfg.maint.range_limit == {8'(model[addr("MAINT_LIMIT_HI")]), 26'(model[addr(
            "MAINT_LIMIT_LO")] >> 6)}, "maint range limit output");
      word = model[addr("ERR_INJECT")];
      check(cfg.inject.slice == 2'(regmap.get("ERR_INJECT", "SLICE", word)), "inject slice output");
      check(cfg.inject.tag_target == 1'(regmap.get("ERR_INJECT", "TAG", word)),
            "inject target output");
      check(cfg.inject.double_bit == 1'(regmap.get("ERR_INJECT", "DOUBLE", word)),
            "inject double output");
      check(!cfg.hold_requests, "hold_requests low");
      check(!cfg.maint.start && !cfg.inject.arm, "no pulse outside a write");
    endtask

    // Every mapped reg_name reads its reset value
    task automatic reset_values();
      reset_model();
      foreach (regmap.registers[r]) begin
        string reg_name;
        reg_name = regmap.registers[r];
        for (int unsigned i = 0; i < regmap.count(reg_name); i++) begin
          if (regmap.mapped(reg_name, i)) begin
            read_expect(reg_name, i, model[addr(reg_name, i)]);
          end else begin
            bit [31:0] data;
            bit err;
            apb.read(12'(addr(reg_name, i)), data, err);
            check(err, $sformatf("%s %0d is outside the build but answered", reg_name, i));
          end
        end
      end
      check_cfg();
      check(!vif.flush_done && !vif.irq, "flush_done and irq low after reset");
      finish_case("reset_values");
    endtask

    // Write every RW field of every reg_name, then read everything back
    task automatic rw_fields();
      for (int round = 0; round < 3; round++) begin
        foreach (regmap.registers[r]) begin
          string reg_name;
          bit [31:0] rw;
          reg_name = regmap.registers[r];
          rw = regmap.access_mask(reg_name, "RW");
          if (rw == '0) continue;
          for (int unsigned i = 0; i < regmap.count(reg_name); i++) begin
            bit [31:0] value;
            if (!regmap.mapped(reg_name, i)) continue;
            case (round)
              0: value = '1;
              1: value = '0;
              default: value = $urandom();
            endcase
            value = legal(reg_name, value);
            write_ok(reg_name, i, value);
            model[addr(reg_name, i)] = (model[addr(reg_name, i)] & ~rw) | (value & rw);
          end
        end
        foreach (regmap.registers[r]) begin
          string reg_name;
          reg_name = regmap.registers[r];
          for (int unsigned i = 0; i < regmap.count(reg_name); i++) begin
            if (regmap.mapped(reg_name, i)) read_expect(reg_name, i, model[addr(reg_name, i)]);
          end
        end
        check_cfg();
      end
      finish_case("rw_fields");
    endtask

    // Byte strobes write only their lanes
    task automatic strobes();
      bit err;
      bit [31:0] expected;
      write_ok("PART_WAYS", 5, 32'h1234_5678);
      apb.write(12'(addr("PART_WAYS", 5)), 32'haabb_ccdd, err, 4'b0101);
      check(!err, "strobe write answered PSLVERR");
      expected = 32'h12bb_56dd;
      read_expect("PART_WAYS", 5, expected);
      model[addr("PART_WAYS", 5)] = expected;
      apb.write(12'(addr("PART_HIGH_WM", 2)), 32'hffff_ffff, err, 4'b0000);
      check(!err, "write without strobes answered PSLVERR");
      read_expect("PART_HIGH_WM", 2, model[addr("PART_HIGH_WM", 2)]);
      finish_case("strobes");
    endtask

    // Unmapped addresses and read-only registers answer PSLVERR
    task automatic unmapped();
      bit used[int unsigned];
      int unsigned probes[$];
      foreach (regmap.registers[r]) begin
        for (int unsigned i = 0; i < regmap.count(regmap.registers[r]); i++) begin
          if (regmap.mapped(regmap.registers[r], i)) used[addr(regmap.registers[r], i)] = 1'b1;
        end
      end
      probes = '{32'h001, 32'h002, 32'h003, 32'h014, 32'h0fc, 32'h101, 32'h600, 32'hffc};
      for (int n = 0; n < 40; n++) probes.push_back($urandom_range(4095));
      foreach (probes[n]) begin
        bit [31:0] data;
        bit err;
        if (used.exists(probes[n])) continue;
        apb.read(12'(probes[n]), data, err);
        check(err && (data == '0), $sformatf("read of unmapped 0x%03x", probes[n]));
        apb.write(12'(probes[n]), $urandom(), err);
        check(err, $sformatf("write to unmapped 0x%03x", probes[n]));
      end
      foreach (regmap.registers[r]) begin
        string reg_name;
        reg_name = regmap.registers[r];
        if (!regmap.read_only(reg_name)) continue;
        for (int unsigned i = 0; i < regmap.count(reg_name); i++) begin
          write_err(reg_name, i, $urandom());
        end
      end
      reset_values_quiet();
      finish_case("unmapped_and_read_only");
    endtask

    task automatic reset_values_quiet();
      foreach (regmap.registers[r]) begin
        string reg_name;
        reg_name = regmap.registers[r];
        if (!regmap.read_only(reg_name)) continue;
        for (int unsigned i = 0; i < regmap.count(reg_name); i++) begin
          read_expect(reg_name, i, model[addr(reg_name, i)]);
        end
      end
    endtask

    // Bank map: positions, drain under hold_requests, and the empty rule
    task automatic bankmap();
      bit [31:0] word;
      bit err;
      int unsigned waited;
      int unsigned hold_cycles;
      hyd_bankmap_t old_map;
      word = '0;
      word = regmap.put("BANKMAP", "EN0", word, 1);
      word = regmap.put("BANKMAP", "POS0", word, 11);
      write_err("BANKMAP", 0, word);
      word = regmap.put("BANKMAP", "POS0", word, 40);
      write_err("BANKMAP", 0, word);
      word = regmap.put("BANKMAP", "POS0", word, 63);
      write_err("BANKMAP", 0, word);
      read_expect("BANKMAP", 0, model[addr("BANKMAP")]);

      // hyd_bankmap(bits = {13, 14, 16, 17}) with the block busy for a while
      word = '0;
      word = regmap.put("BANKMAP", "POS0", word, 13);
      word = regmap.put("BANKMAP", "EN0", word, 1);
      word = regmap.put("BANKMAP", "POS1", word, 14);
      word = regmap.put("BANKMAP", "EN1", word, 1);
      word = regmap.put("BANKMAP", "POS2", word, 16);
      word = regmap.put("BANKMAP", "EN2", word, 1);
      word = regmap.put("BANKMAP", "POS3", word, 17);
      word = regmap.put("BANKMAP", "EN3", word, 1);
      old_map = vif.reg_cfg.bankmap;
      vif.idle = 1'b0;
      hold_cycles = 0;
      waited = 0;
      fork
        apb.write(12'(addr("BANKMAP")), word, err);
        begin
          // Single idle cycles must not be taken as drained
          for (int n = 0; n < 40; n++) begin
            @(negedge vif.clk);
            if (vif.reg_cfg.hold_requests) hold_cycles++;
            vif.idle = (n % 4 == 1);
          end
          check(vif.reg_cfg.bankmap == old_map, "bank map changed before the block drained");
          vif.idle = 1'b1;
        end
      join
      check(!err, "bank map write on an empty cache answered PSLVERR");
      check(hold_cycles > 30, $sformatf("hold_requests high %0d cycles of 40", hold_cycles));
      @(negedge vif.clk);
      check(!vif.reg_cfg.hold_requests, "hold_requests released");
      model[addr("BANKMAP")] = word;
      read_expect("BANKMAP", 0, word);
      check(vif.reg_cfg.bankmap.enable == 4'hf, "bank map enables after commit");
      check(vif.reg_cfg.bankmap.position[2] == 6'd16, "bank bit 2 position after commit");

      // Rejected on a non-empty cache, map unchanged
      vif.slice_status[NumSlices-1].empty = 1'b0;
      word = regmap.put("BANKMAP", "POS3", word, 39);
      write_err("BANKMAP", 0, word);
      check(!vif.reg_cfg.hold_requests, "hold_requests released after a rejected map");
      vif.slice_status[NumSlices-1].empty = 1'b1;
      read_expect("BANKMAP", 0, model[addr("BANKMAP")]);

      // A disabled entry may hold any position
      word = regmap.put("BANKMAP", "EN3", word, 0);
      word = regmap.put("BANKMAP", "POS3", word, 2);
      write_ok("BANKMAP", 0, word);
      model[addr("BANKMAP")] = word;
      read_expect("BANKMAP", 0, word);
      finish_case("bankmap");
    endtask

    // A dirty cap whose share is below a slice's dirty count is rejected
    task automatic dirty_cap();
      int unsigned part;
      int unsigned counts  [$];
      int unsigned highest;
      part = 5;
      highest = 0;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        counts.push_back($urandom_range(200, 1));
        vif.slice_status[s].count[part].dirty_lines = 20'(counts[s]);
        if (counts[s] > highest) highest = counts[s];
      end
      write_err("PART_DIRTY_CAP", part, (highest << SliceShift) - 1);
      read_expect("PART_DIRTY_CAP", part, model[addr("PART_DIRTY_CAP", part)]);
      check(vif.reg_cfg.part[part].dirty_cap == 20'(model[addr("PART_DIRTY_CAP", part)]),
            "rejected cap left the output unchanged");
      write_ok("PART_DIRTY_CAP", part, highest << SliceShift);
      model[addr("PART_DIRTY_CAP", part)] = highest << SliceShift;
      read_expect("PART_DIRTY_CAP", part, highest << SliceShift);

      // hyd_part(3, ways = 0x00F0, stash_ways = 0x0030, dirty_cap = 512)
      write_ok("PART_WAYS", 3, 32'h0030_00f0);
      write_ok("PART_DIRTY_CAP", 3, 512);
      check(vif.reg_cfg.part[3].way_mask == 16'h00f0, "hyd_part way mask");
      check(vif.reg_cfg.part[3].stash_mask == 16'h0030, "hyd_part stash ways");
      check(vif.reg_cfg.part[3].dirty_cap == 20'd512, "hyd_part dirty cap");
      model[addr("PART_WAYS", 3)] = 32'h0030_00f0;
      model[addr("PART_DIRTY_CAP", 3)] = 512;

      // A dirty count that rises five cycles after the new cap is applied, as a
      // line that turned dirty under the old cap would, is caught
      fork
        write_err("PART_DIRTY_CAP", 3, 4 << SliceShift);
        begin
          cycles(8);
          vif.slice_status[0].count[3].dirty_lines = 20'd5;
        end
      join
      check(vif.reg_cfg.part[3].dirty_cap == 20'd512, "cap restored after a late dirty count");
      for (int unsigned s = 0; s < NumSlices; s++) vif.slice_status[s].count = '0;
      finish_case("dirty_cap");
    endtask

    // Window size and alignment rules
    task automatic windows();
      bit [31:0] ctrl;
      bit [39:0] base;
      int unsigned w;
      w = 5;
      write_ok("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "SIZE_LOG2", '0, 6));
      // hyd_cqwin(5, base = 0x8_4000_0000, size = 4 KiB, part = 3, event = 5)
      base = 40'h8_4000_0000;
      write_ok("CQWIN_BASE_LO", w, base[31:0]);
      write_ok("CQWIN_BASE_HI", w, 32'(base[39:32]));
      ctrl = '0;
      ctrl = regmap.put("CQWIN_CTRL", "EN", ctrl, 1);
      ctrl = regmap.put("CQWIN_CTRL", "SIZE_LOG2", ctrl, 12);
      ctrl = regmap.put("CQWIN_CTRL", "PART", ctrl, 3);
      ctrl = regmap.put("CQWIN_CTRL", "EVENT", ctrl, 5);
      write_ok("CQWIN_CTRL", w, ctrl);
      check(vif.reg_cfg.window[w].enable, "hyd_cqwin enable");
      check(vif.reg_cfg.window[w].base == base[39:6], "hyd_cqwin base");
      check(vif.reg_cfg.window[w].size_log2 == 5'd12, "hyd_cqwin size");
      check(vif.reg_cfg.window[w].part == 4'd3, "hyd_cqwin partition");
      check(vif.reg_cfg.window[w].event_id == 5'd5, "hyd_cqwin event");

      // Size outside 6..20, or a base not aligned to the size
      write_err("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "SIZE_LOG2", ctrl, 5));
      write_err("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "SIZE_LOG2", ctrl, 21));
      write_err("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "SIZE_LOG2", ctrl, 0));
      write_err("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "SIZE_LOG2", ctrl, 31));
      write_ok("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "SIZE_LOG2", ctrl, 20));
      write_err("CQWIN_BASE_LO", w, 32'h0008_0000);
      write_ok("CQWIN_BASE_LO", w, 32'h0010_0000);
      write_ok("CQWIN_BASE_HI", w, 32'h0000_0003);
      write_err("CQWIN_BASE_LO", w, 32'h0010_0040);
      write_ok("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "SIZE_LOG2", ctrl, 6));
      write_ok("CQWIN_BASE_LO", w, 32'h0010_0040);
      write_err("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "SIZE_LOG2", ctrl, 7));
      // A disabled window takes any base, and the size is still checked
      write_ok("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "EN", ctrl, 0));
      write_ok("CQWIN_BASE_LO", w, 32'h0000_0fc0);
      write_err("CQWIN_CTRL", w, regmap.put("CQWIN_CTRL", "EN", ctrl, 1));
      write_err("CQWIN_CTRL", w, regmap.put(
                "CQWIN_CTRL", "SIZE_LOG2", regmap.put("CQWIN_CTRL", "EN", ctrl, 0), 25));
      ctrl = regmap.put("CQWIN_CTRL", "EN", ctrl, 0);
      read_expect("CQWIN_CTRL", w, ctrl);
      read_expect("CQWIN_BASE_LO", w, 32'h0000_0fc0);
      read_expect("CQWIN_BASE_HI", w, 32'h0000_0003);
      model[addr("CQWIN_CTRL", w)] = ctrl;
      model[addr("CQWIN_BASE_LO", w)] = 32'h0000_0fc0;
      model[addr("CQWIN_BASE_HI", w)] = 32'h0000_0003;
      check_cfg();
      finish_case("windows");
    endtask

    // Slices answer a start: done levels fall the next cycle and rise after
    // their own delay (a delay of 0 leaves the slice busy until the test says)
    int unsigned done_delay[NumSlices];

    task automatic slice_model();
      forever begin
        @(posedge vif.clk);
        if (vif.reg_cfg.maint.start) begin
          bit flush;
          flush = (vif.reg_cfg.maint.op == MaintFlushAll);
          @(negedge vif.clk);
          for (int unsigned s = 0; s < NumSlices; s++) begin
            vif.slice_status[s].maint_done = 1'b0;
            vif.slice_status[s].flush_done = 1'b0;
          end
          for (int unsigned s = 0; s < NumSlices; s++) begin
            automatic int unsigned slice = s;
            automatic int unsigned delay = done_delay[s];
            if (delay != 0) begin
              fork
                begin
                  cycles(delay);
                  vif.slice_status[slice].maint_done = 1'b1;
                  vif.slice_status[slice].flush_done = flush;
                end
              join_none
            end
          end
        end
      end
    endtask

    function void set_delays(int unsigned low, int unsigned high);
      for (int unsigned s = 0; s < NumSlices; s++) done_delay[s] = $urandom_range(high, low);
    endfunction

    task automatic wait_pulse(output int unsigned pulses, output hyd_maint_cmd_t seen,
                              input int unsigned span);
      pulses = 0;
      seen   = '0;
      for (int unsigned n = 0; n < span; n++) begin
        @(posedge vif.clk);
        if (vif.reg_cfg.maint.start) begin
          pulses++;
          seen = vif.reg_cfg.maint;
        end
      end
    endtask

    function bit [31:0] maint_word(string op, string scope, int unsigned part, bit start);
      bit [31:0] word;
      word = '0;
      word = regmap.put("MAINT_CMD", "OP", word, regmap.value("MAINT_CMD", "OP", op));
      word = regmap.put("MAINT_CMD", "SCOPE", word, regmap.value("MAINT_CMD", "SCOPE", scope));
      word = regmap.put("MAINT_CMD", "PART", word, part);
      word = regmap.put("MAINT_CMD", "START", word, int'(start));
      return word;
    endfunction

    task automatic maintenance();
      bit [31:0] status;
      bit [31:0] word;
      int unsigned pulses;
      hyd_maint_cmd_t seen;
      bit [31:0] busy;
      busy = regmap.find("MAINT_STATUS", "BUSY").mask();

      // Rejected values
      write_err("MAINT_CMD", 0, regmap.put("MAINT_CMD", "OP", '0, 3));
      write_err("MAINT_CMD", 0, regmap.put("MAINT_CMD", "SCOPE", '0, 3));
      write_ok("MAINT_BASE_LO", 0, 32'h0000_2000);
      write_ok("MAINT_BASE_HI", 0, 32'h0000_0001);
      write_ok("MAINT_LIMIT_LO", 0, 32'h0000_1fc0);
      write_ok("MAINT_LIMIT_HI", 0, 32'h0000_0001);
      write_err("MAINT_CMD", 0, maint_word("CLEAN", "RANGE", 0, 1));
      write_ok("MAINT_LIMIT_LO", 0, 32'h0000_2000);
      model[addr("MAINT_BASE_LO")]  = 32'h0000_2000;
      model[addr("MAINT_BASE_HI")]  = 32'h0000_0001;
      model[addr("MAINT_LIMIT_LO")] = 32'h0000_2000;
      model[addr("MAINT_LIMIT_HI")] = 32'h0000_0001;

      // hyd_maint(CLEAN_INV, part = 3)
      set_delays(80, 120);
      word = maint_word("CLEAN_INV", "PART", 3, 1);
      fork
        write_ok("MAINT_CMD", 0, word);
        wait_pulse(pulses, seen, 12);
      join
      check(pulses == 1, $sformatf("start pulsed %0d times", pulses));
      check(seen.op == MaintCleanInv && seen.scope == ScopePart && seen.part == 4'd3,
            "start carries the command");
      read_value("MAINT_STATUS", 0, status);
      check((status & busy) != 0, "busy after start");
      write_err("MAINT_CMD", 0, word);
      write_err("MAINT_CMD", 0, maint_word("CLEAN", "ALL", 0, 0));
      write_err("MAINT_BASE_LO", 0, 32'h0000_4000);
      write_err("MAINT_LIMIT_HI", 0, 32'h0000_0002);
      read_expect("MAINT_CMD", 0, maint_word("CLEAN_INV", "PART", 3, 0));
      cycles(120);
      read_value("MAINT_STATUS", 0, status);
      check(status == regmap.find("MAINT_STATUS", "DONE").mask(), $sformatf(
            "status 0x%08x after every slice finished", status));
      read_value("IRQ_STATUS", 0, status);
      check(regmap.get("IRQ_STATUS", "MAINT_DONE", status) == 1, "MAINT_DONE interrupt status");
      write_ok("IRQ_STATUS", 0, regmap.find("IRQ_STATUS", "MAINT_DONE").mask());
      read_expect("IRQ_STATUS", 0, '0);

      // One slow slice keeps the operation busy
      set_delays(5, 10);
      done_delay[NumSlices-1] = 0;
      write_ok("MAINT_CMD", 0, maint_word("CLEAN", "ALL", 0, 1));
      cycles(30);
      read_value("MAINT_STATUS", 0, status);
      check((status & busy) != 0, "busy while one slice works");
      vif.slice_status[NumSlices-1].maint_done = 1'b1;
      cycles(4);
      read_value("MAINT_STATUS", 0, status);
      check((status & busy) == 0, "idle once the last slice finished");

      // hyd_maint(FLUSH_ALL); then wait for flush_done
      set_delays(10, 40);
      fork
        write_ok("MAINT_CMD", 0, maint_word("FLUSH_ALL", "ALL", 0, 1));
        wait_pulse(pulses, seen, 12);
      join
      check(pulses == 1 && seen.op == MaintFlushAll, "FLUSH_ALL start pulse");
      check(!vif.flush_done, "flush_done low while the slices flush");
      cycles(50);
      check(vif.flush_done, "flush_done output after every slice flushed");
      read_value("MAINT_STATUS", 0, status);
      check(regmap.get("MAINT_STATUS", "FLUSH_DONE", status) == 1, "FLUSH_DONE status");
      read_value("IRQ_STATUS", 0, status);
      check(regmap.get("IRQ_STATUS", "FLUSH_DONE", status) == 1, "FLUSH_DONE interrupt status");
      write_ok("IRQ_STATUS", 0, '1);

      // The next start clears flush_done
      set_delays(20, 20);
      write_ok("MAINT_CMD", 0, maint_word("CLEAN", "ALL", 0, 1));
      check(!vif.flush_done, "flush_done cleared by the next start");
      cycles(30);
      check(!vif.flush_done, "flush_done stays low after a CLEAN");
      read_value("MAINT_STATUS", 0, status);
      check((status & busy) == 0, "CLEAN finished");
      write_ok("IRQ_STATUS", 0, '1);
      model[addr("MAINT_CMD")] = maint_word("CLEAN", "ALL", 0, 0);
      finish_case("maintenance");
    endtask

    // Error events: counters, status, first log and interrupt
    task automatic errors();
      int unsigned expected[5];
      bit [31:0] word;
      bit [31:0] irq_bits;
      int unsigned sources;
      sources = NumSlices + NumMemPorts;
      model[addr("IRQ_ENABLE")] = regmap.reset_word("IRQ_ENABLE", 0);
      write_ok("IRQ_ENABLE", 0, model[addr("IRQ_ENABLE")]);
      write_ok("IRQ_STATUS", 0, '1);
      cycles(2);
      check(!vif.irq, "irq low before the error case");

      // A slice and a memory port error in one cycle; the slice is logged
      @(negedge vif.clk);
      slice_event(NumSlices - 1,
                  '{
                      valid: 1'b1,
                      kind: ErrDataSingle,
                      slice: 2'(NumSlices - 1),
                      set: 10'h2a5,
                      way: 4'hc,
                      line: 34'h2_dead_beef & 34'h3_ffff_ffff
                  });
      vif.mem_err[0] = '{
          valid: 1'b1,
          kind: ErrWriteResp,
          slice: 2'd0,
          set: '0,
          way: '0,
          line: 34'h1_2345_6789
      };
      @(negedge vif.clk);
      slices_silent();
      vif.mem_err[0] = '0;
      expected[0] = 1;
      expected[4] = 1;
      cycles(4);
      read_expect("ERR_STATUS", 0, regmap.find("ERR_STATUS", "CORRECTED").mask() | regmap.find(
                  "ERR_STATUS", "WRITE").mask());
      word = '0;
      word = regmap.put("ERR_LOG_INFO", "VALID", word, 1);
      word = regmap.put("ERR_LOG_INFO", "KIND", word,
                        regmap.value("ERR_LOG_INFO", "KIND", "CORRECTED"));
      word = regmap.put("ERR_LOG_INFO", "SLICE", word, NumSlices - 1);
      word = regmap.put("ERR_LOG_INFO", "SET", word, 'h2a5);
      word = regmap.put("ERR_LOG_INFO", "WAY", word, 'hc);
      read_expect("ERR_LOG_INFO", 0, word);
      read_expect("ERR_LOG_ADDR_LO", 0, 32'hdead_beef << 6);
      read_expect("ERR_LOG_ADDR_HI", 0, (32'h2 << 6) | (32'hdead_beef >> 26));
      irq_bits = regmap.find("IRQ_STATUS", "CORRECTED").mask() |
          regmap.find("IRQ_STATUS", "WRITE").mask();
      read_expect("IRQ_STATUS", 0, irq_bits);
      check(vif.irq, "irq raised by a memory write error at reset enables");

      // Clearing the enabled bit drops irq, the corrected bit is not enabled
      // irq falls as the status bit reads back clear, with no cycle of lag
      write_ok("IRQ_STATUS", 0, regmap.find("IRQ_STATUS", "WRITE").mask());
      check(!vif.irq, "irq falls once the enabled status is cleared");
      write_ok("IRQ_ENABLE", 0, regmap.find("IRQ_ENABLE", "CORRECTED").mask());
      cycles(2);
      check(vif.irq, "irq follows a newly enabled status bit");
      write_ok("IRQ_STATUS", 0, '1);
      write_ok("IRQ_ENABLE", 0, model[addr("IRQ_ENABLE")]);
      cycles(2);
      check(!vif.irq, "irq low after clearing");

      // W1C on the status, with 0 bits left alone
      write_ok("ERR_STATUS", 0, '0);
      read_expect("ERR_STATUS", 0, regmap.find("ERR_STATUS", "CORRECTED").mask() | regmap.find(
                  "ERR_STATUS", "WRITE").mask());
      write_ok("ERR_STATUS", 0, regmap.find("ERR_STATUS", "WRITE").mask());
      read_expect("ERR_STATUS", 0, regmap.find("ERR_STATUS", "CORRECTED").mask());

      // Random events from every source, up to four a slice in one cycle; the log
      // keeps the first
      for (int n = 0; n < 200; n++) begin
        @(negedge vif.clk);
        for (int unsigned e = 0; e < sources; e++) begin
          hyd_err_event_t event_now;
          int unsigned counts[5];
          event_now = '0;
          counts = '{default: 0};
          if (e < NumSlices) begin
            for (int unsigned source = 0; source < SliceErrSources; source++) begin
              if ($urandom_range(2) == 0) begin
                int unsigned kind;
                kind = $urandom_range(3, 1);
                counts[kind-1]++;
                expected[kind-1]++;
                if (!event_now.valid) begin
                  event_now.valid = 1'b1;
                  event_now.kind  = hyd_err_kind_e'(kind);
                  event_now.line  = {$urandom(), 2'b0};
                end
              end
            end
            slice_errors(e, event_now, counts);
          end else begin
            if ($urandom_range(3) == 0) begin
              event_now.valid = 1'b1;
              event_now.kind  = hyd_err_kind_e'($urandom_range(5, 1));
              event_now.line  = {$urandom(), 2'b0};
              expected[int'(event_now.kind)-1]++;
            end
            vif.mem_err[e-NumSlices] = event_now;
          end
        end
      end
      @(negedge vif.clk);
      slices_silent();
      vif.mem_err = '0;
      cycles(4);
      for (int unsigned k = 0; k < 5; k++) read_expect("ERR_COUNT", k, expected[k]);
      read_expect("ERR_LOG_INFO", 0, word);

      // Clearing the log lets the next error in
      write_ok("ERR_LOG_INFO", 0, regmap.find("ERR_LOG_INFO", "VALID").mask());
      read_expect("ERR_LOG_INFO", 0, '0);
      @(negedge vif.clk);
      vif.mem_err[NumMemPorts-1] = '{
          valid: 1'b1,
          kind: ErrFillResp,
          slice: 2'd1,
          set: '0,
          way: '0,
          line: 34'h0_0000_0040
      };
      @(negedge vif.clk);
      vif.mem_err = '0;
      cycles(3);
      word = '0;
      word = regmap.put("ERR_LOG_INFO", "VALID", word, 1);
      word = regmap.put("ERR_LOG_INFO", "KIND", word, regmap.value("ERR_LOG_INFO", "KIND", "FILL"));
      word = regmap.put("ERR_LOG_INFO", "SLICE", word, 1);
      read_expect("ERR_LOG_INFO", 0, word);
      read_expect("ERR_LOG_ADDR_LO", 0, 32'h0000_1000);

      // A write clears a counter
      write_ok("ERR_COUNT", 2, 32'h1234);
      read_expect("ERR_COUNT", 2, '0);
      read_expect("ERR_COUNT", 3, expected[3] + 1);
      for (int unsigned k = 0; k < 5; k++) write_ok("ERR_COUNT", k, '0);
      write_ok("ERR_STATUS", 0, '1);
      write_ok("ERR_LOG_INFO", 0, '1);
      write_ok("IRQ_STATUS", 0, '1);
      cycles(2);
      check(!vif.irq, "irq low at the end of the error case");
      finish_case("errors");
    endtask

    function automatic bit [31:0] log_word(hyd_err_event_t logged);
      bit [31:0] word;
      word = '0;
      word = regmap.put("ERR_LOG_INFO", "VALID", word, 1);
      word = regmap.put("ERR_LOG_INFO", "KIND", word, int'(logged.kind));
      word = regmap.put("ERR_LOG_INFO", "SLICE", word, int'(logged.slice));
      word = regmap.put("ERR_LOG_INFO", "SET", word, int'(logged.set));
      word = regmap.put("ERR_LOG_INFO", "WAY", word, int'(logged.way));
      return word;
    endfunction

    // Every slice at four errors a cycle, and the log's rule for events of one cycle
    task automatic error_bursts();
      int unsigned counts[5];
      hyd_err_event_t first[MaxSlices];
      hyd_err_event_t mem_event;
      int unsigned cycles_run;
      for (int unsigned s = 0; s < NumSlices; s++) begin
        first[s] = '{
            valid: 1'b1,
            kind: ErrTagParity,
            slice: 2'(s),
            set: 10'(17 * s + 3),
            way: 4'(s + 5),
            line: 34'(s * 64 + 9)
        };
      end
      mem_event = '{
          valid: 1'b1,
          kind: ErrWriteResp,
          slice: '0,
          set: '0,
          way: '0,
          line: 34'h77
      };

      // Two tag and two data errors from every slice, every cycle
      cycles_run = 100 + $urandom_range(20);
      counts = '{2, 0, 2, 0, 0};
      @(negedge vif.clk);
      for (int n = 0; n < int'(cycles_run); n++) begin
        for (int unsigned s = 0; s < NumSlices; s++) slice_errors(s, first[s], counts);
        @(negedge vif.clk);
      end
      slices_silent();
      cycles(4);
      read_expect("ERR_COUNT", 0, 2 * NumSlices * cycles_run);
      read_expect("ERR_COUNT", 1, 0);
      read_expect("ERR_COUNT", 2, 2 * NumSlices * cycles_run);
      read_expect("ERR_LOG_INFO", 0, log_word(first[0]));

      // A later event of a lower slice does not replace the first
      write_ok("ERR_LOG_INFO", 0, regmap.find("ERR_LOG_INFO", "VALID").mask());
      @(negedge vif.clk);
      slice_event(NumSlices - 1, first[NumSlices-1]);
      vif.mem_err[0] = mem_event;
      @(negedge vif.clk);
      slice_event(NumSlices - 1, '0);
      vif.mem_err[0] = '0;
      slice_event(0, first[0]);
      @(negedge vif.clk);
      slices_silent();
      cycles(3);
      read_expect("ERR_LOG_INFO", 0, log_word(first[NumSlices-1]));
      read_expect("ERR_LOG_ADDR_LO", 0, 32'(first[NumSlices-1].line) << 6);

      // In one cycle the lowest slice wins, and any slice wins over a memory port
      write_ok("ERR_LOG_INFO", 0, regmap.find("ERR_LOG_INFO", "VALID").mask());
      @(negedge vif.clk);
      for (int unsigned s = NumSlices - 1; s > 0; s--) slice_event(s, first[s]);
      vif.mem_err[0] = mem_event;
      @(negedge vif.clk);
      slices_silent();
      vif.mem_err[0] = '0;
      cycles(3);
      read_expect("ERR_LOG_INFO", 0, log_word(first[1]));
      write_ok("ERR_LOG_INFO", 0, regmap.find("ERR_LOG_INFO", "VALID").mask());
      @(negedge vif.clk);
      for (int unsigned s = 0; s < NumSlices; s++) slice_event(s, first[s]);
      @(negedge vif.clk);
      slices_silent();
      cycles(3);
      read_expect("ERR_LOG_INFO", 0, log_word(first[0]));

      for (int unsigned k = 0; k < 5; k++) write_ok("ERR_COUNT", k, '0);
      write_ok("ERR_STATUS", 0, '1);
      write_ok("ERR_LOG_INFO", 0, '1);
      write_ok("IRQ_STATUS", 0, '1);
      finish_case("error_bursts");
    endtask

    // Error injection arms for exactly one cycle
    task automatic injection();
      bit [31:0] word;
      int unsigned pulses;
      hyd_inject_cmd_t seen;
      word   = '0;
      word   = regmap.put("ERR_INJECT", "SLICE", word, NumSlices - 1);
      word   = regmap.put("ERR_INJECT", "TAG", word, 1);
      word   = regmap.put("ERR_INJECT", "DOUBLE", word, 1);
      pulses = 0;
      fork
        write_ok("ERR_INJECT", 0, word);
        for (int n = 0; n < 12; n++) begin
          @(posedge vif.clk);
          if (vif.reg_cfg.inject.arm) begin
            pulses++;
            seen = vif.reg_cfg.inject;
          end
        end
      join
      check(pulses == 1, $sformatf("arm pulsed %0d times", pulses));
      check(seen.slice == 2'(NumSlices - 1) && seen.tag_target && seen.double_bit,
            "arm carries the injection fields");
      model[addr("ERR_INJECT")] = word;
      read_expect("ERR_INJECT", 0, word);
      if (NumSlices < 4) begin
        write_err("ERR_INJECT", 0, regmap.put("ERR_INJECT", "SLICE", '0, NumSlices));
      end
      finish_case("injection");
    endtask

    // Per-partition counters summed over slices
    task automatic counters();
      int unsigned hits[NumPartitions];
      int unsigned misses[NumPartitions];
      int unsigned sums[3][NumPartitions];
      for (int unsigned p = 0; p < NumPartitions; p++) begin
        sums[0][p] = 0;
        sums[1][p] = 0;
        sums[2][p] = 0;
        for (int unsigned s = 0; s < NumSlices; s++) begin
          int unsigned valid_lines;
          int unsigned dirty_lines;
          int unsigned stash_lines;
          valid_lines = $urandom_range(Cfg.SetsPerSlice * Cfg.NumWays);
          dirty_lines = $urandom_range(valid_lines);
          stash_lines = $urandom_range(valid_lines);
          if (p == 7) valid_lines = (1 << LineCountWidth) - 1;
          vif.slice_status[s].count[p].valid_lines = 20'(valid_lines);
          vif.slice_status[s].count[p].dirty_lines = 20'(dirty_lines);
          vif.slice_status[s].count[p].stash_lines = 20'(stash_lines);
          sums[0][p] += valid_lines;
          sums[1][p] += dirty_lines;
          sums[2][p] += stash_lines;
        end
      end
      for (int unsigned p = 0; p < NumPartitions; p++) begin
        read_expect("CNT_VALID", p, sums[0][p]);
        read_expect("CNT_DIRTY", p, sums[1][p]);
        read_expect("CNT_STASH", p, sums[2][p]);
      end

      // Each bank reads at most once a cycle, and both banks often read one partition
      foreach (hits[p]) begin
        hits[p]   = 0;
        misses[p] = 0;
      end
      for (int n = 0; n < 300; n++) begin
        @(negedge vif.clk);
        for (int unsigned s = 0; s < NumSlices; s++) begin
          int unsigned part;
          vif.slice_status[s].read_hit = '0;
          vif.slice_status[s].read_miss = '0;
          part = (n < 150) ? 6 : $urandom_range(NumPartitions - 1);
          for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
            if ($urandom_range(3) == 0) part = $urandom_range(NumPartitions - 1);
            if ($urandom_range(4) == 0) continue;
            if (n < 150 || $urandom_range(1) == 0) begin
              vif.slice_status[s].read_hit[part]++;
              hits[part]++;
            end else begin
              vif.slice_status[s].read_miss[part]++;
              misses[part]++;
            end
          end
        end
      end
      @(negedge vif.clk);
      for (int unsigned s = 0; s < NumSlices; s++) begin
        vif.slice_status[s].read_hit  = '0;
        vif.slice_status[s].read_miss = '0;
      end
      cycles(3);
      for (int unsigned p = 0; p < NumPartitions; p++) begin
        read_expect("CNT_READ_HIT", p, hits[p]);
        read_expect("CNT_READ_MISS", p, misses[p]);
      end
      write_ok("CNT_READ_HIT", 9, '0);
      write_ok("CNT_READ_MISS", 4, 32'hffff_ffff);
      read_expect("CNT_READ_HIT", 9, '0);
      read_expect("CNT_READ_MISS", 4, '0);
      read_expect("CNT_READ_HIT", 8, hits[8]);
      read_expect("CNT_READ_MISS", 5, misses[5]);
      write_err("CNT_VALID", 2, '0);
      for (int unsigned s = 0; s < NumSlices; s++) vif.slice_status[s].count = '0;
      finish_case("counters");
    endtask

    // The counter saturates and a clear keeps the events of its own cycle
    task automatic saturation();
      vif.sat_clear = 1'b1;
      vif.sat_inc   = '0;
      @(negedge vif.clk);
      vif.sat_clear = 1'b0;
      for (int n = 0; n < 6; n++) begin
        vif.sat_inc = 3'd3;
        @(negedge vif.clk);
      end
      check(vif.sat_count == 4'hf, $sformatf(
            "4-bit counter holds 0x%0x after 18 events", vif.sat_count));
      vif.sat_inc   = 3'd2;
      vif.sat_clear = 1'b1;
      @(negedge vif.clk);
      vif.sat_clear = 1'b0;
      vif.sat_inc   = '0;
      check(vif.sat_count == 4'd2, "clear keeps the events of its own cycle");
      @(negedge vif.clk);
      check(vif.sat_count == 4'd2, "counter holds without events");
      finish_case("saturation");
    endtask

    // The power-fail input is recorded, and software may not start an operation after it
    task automatic power_fail();
      bit [31:0] status;
      @(negedge vif.clk);
      vif.power_fail = 1'b1;
      cycles(3);
      vif.power_fail = 1'b0;
      cycles(2);
      read_value("MAINT_STATUS", 0, status);
      check(regmap.get("MAINT_STATUS", "POWER_FAIL", status) == 1, "POWER_FAIL status");
      read_value("IRQ_STATUS", 0, status);
      check(regmap.get("IRQ_STATUS", "POWER_FAIL", status) == 1, "POWER_FAIL interrupt status");
      write_err("MAINT_CMD", 0, maint_word("FLUSH_ALL", "ALL", 0, 1));
      write_ok("IRQ_STATUS", 0, '1);
      read_value("MAINT_STATUS", 0, status);
      check(regmap.get("MAINT_STATUS", "POWER_FAIL", status) == 1, "POWER_FAIL stays set");
      finish_case("power_fail");
    endtask

    task automatic run();
      quiet();
      apb.idle_bus();
      vif.sat_clear = 1'b0;
      vif.sat_inc   = '0;
      cycles(5);
      set_delays(10, 20);
      fork
        slice_model();
      join_none
      reset_values();
      rw_fields();
      strobes();
      unmapped();
      bankmap();
      dirty_cap();
      windows();
      maintenance();
      errors();
      error_bursts();
      injection();
      counters();
      saturation();
      power_fail();
    endtask
  endclass

endpackage
