// Reference models and result bookkeeping of the throttle unit testbench
package throttle_tb_pkg;

  import hyd_pkg::*;

  // Results of every bench
  class tb_results;
    static int passed = 0;
    static int failed = 0;

    static function void report(string name, int errors, string note = "");
      if (errors == 0) begin
        $display("PASS %s %s", name, note);
        passed++;
      end else begin
        $display("FAIL %s: %0d errors %s", name, errors, note);
        failed++;
      end
    endfunction
  endclass

  // Line counts of one slice, per partition, as the specification defines them
  class part_model;
    int shift;
    int lines[NumPartitions][2][2];  // [partition][dirty][stash]
    int held[NumPartitions][2];  // clean lines held by a granted write hit, by stash flag
    int dirty_reserved[NumPartitions];
    int cap[NumPartitions];
    int high_wm[NumPartitions];
    int stash_limit[NumPartitions];

    function new(int slice_shift);
      shift = slice_shift;
      clear();
    endfunction

    function void clear();
      foreach (lines[part, dirty, stash]) lines[part][dirty][stash] = 0;
      foreach (held[part, stash]) held[part][stash] = 0;
      foreach (dirty_reserved[part]) begin
        dirty_reserved[part] = 0;
      end
    endfunction

    function int share(int limit);
      return limit >> shift;
    endfunction

    function int valid(int part);
      return lines[part][0][0] + lines[part][0][1] + lines[part][1][0] + lines[part][1][1] +
          held[part][0] + held[part][1];
    endfunction

    function int dirty(int part);
      return lines[part][1][0] + lines[part][1][1];
    endfunction

    function int stash(int part);
      return lines[part][0][1] + lines[part][1][1] + held[part][1];
    endfunction

    function int dirty_room(int part);
      return share(cap[part]) - dirty(part) - dirty_reserved[part];
    endfunction

    function int stash_room(int part);
      return share(stash_limit[part]) - stash(part);
    endfunction

    function bit at_cap(int part);
      return dirty_room(part) <= 0;
    endfunction

    function bit above_high_wm(int part);
      return dirty(part) != 0 && dirty(part) >= share(high_wm[part]);
    endfunction

    function bit dirty_nonzero_at_cap();
      for (int part = 0; part < NumPartitions; part++) begin
        if (dirty(part) != 0 && at_cap(part)) return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit empty();
      for (int part = 0; part < NumPartitions; part++) begin
        if (valid(part) != 0) return 1'b0;
      end
      return 1'b1;
    endfunction
  endclass

  // Per-set dirty marks of one bank, searched one set at a time
  class dirty_vec_model;
    int num_sets;
    bit marks[];

    function new(int sets);
      num_sets = sets;
      marks = new[sets];
    endfunction

    function void clear();
      foreach (marks[set]) marks[set] = 1'b0;
    endfunction

    function int find(int start);
      for (int set = start; set < num_sets; set++) begin
        if (marks[set]) return set;
      end
      return -1;
    endfunction

    function bit any();
      foreach (marks[set]) if (marks[set]) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  // Allowed ways of an install, by the rules of the specification
  class way_rule;
    static function void expect_ways(input hyd_part_cfg_t cfg, input int num_ways, input bit stash,
                                     input bit stash_room, output logic [MaxWays-1:0] ways,
                                     output bit as_stash, output bit none, output bit ask);
      logic [MaxWays-1:0] all_ways;
      logic [MaxWays-1:0] stash_ways;
      logic [MaxWays-1:0] ordinary;
      all_ways = '0;
      for (int way = 0; way < num_ways; way++) all_ways[way] = cfg.way_mask[way];
      stash_ways = '0;
      for (int way = 0; way < num_ways; way++) begin
        stash_ways[way] = cfg.way_mask[way] && cfg.stash_mask[way];
      end
      ordinary = all_ways;
      for (int way = 0; way < num_ways; way++) begin
        if (stash_ways[way]) ordinary[way] = 1'b0;
      end
      if (ordinary == '0) ordinary = all_ways;
      ask = stash && stash_ways != '0;
      as_stash = ask && stash_room;
      ways = as_stash ? stash_ways : ordinary;
      none = all_ways == '0;
    endfunction
  endclass

endpackage
