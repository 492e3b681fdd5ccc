// Compares every R beat and B with the reference model

class hyd_scoreboard;
  hyd_ref_model model;
  longint reads_checked;
  longint writes_checked;
  longint beats_checked;
  longint bytes_checked;
  longint ambiguous_bytes;
  int unsigned mismatches;

  function new(hyd_ref_model m);
    model = m;
  endfunction

  function void check_resp(hyd_axi_txn t, string what, bit [1:0] resp, output bit skip_data);
    skip_data = 0;
    if (t.expect_slverr) begin
      if (resp != RespSlverr) begin
        tb_error($sformatf("%s resp %0d, SLVERR expected: %s", what, resp, t.describe()));
      end
      skip_data = 1;
    end else if (t.allow_slverr && resp == RespSlverr) begin
      skip_data = 1;
    end else if (resp != RespOkay) begin
      tb_error($sformatf("%s resp %0d, OKAY expected: %s", what, resp, t.describe()));
      skip_data = 1;
    end
  endfunction

  function void read_beat(hyd_axi_txn t, int unsigned index, beat_t data, bit [1:0] resp,
                          longint valid_cycle);
    int unsigned lo;
    int unsigned hi;
    addr_t a;
    line_t line;
    int unsigned line_off;
    line_data_t settled;
    bit is_settled;
    bit skip;
    byte unsigned values[$];
    beats_checked++;
    t.rresp_seen.push_back(resp);
    t.rdata_seen.push_back(data);
    check_resp(t, $sformatf("R beat %0d", index), resp, skip);
    if (skip || t.skip_data_check) return;
    t.beat_lanes(index, lo, hi);
    a = t.beat_addr(index);
    line = a[AddrWidth-1:LineOffsetWidth];
    line_off = (a[5:0] / BeatBytes) * BeatBytes;
    is_settled = model.settled_line(line, settled);
    for (int unsigned b = lo; b <= hi; b++) begin
      byte unsigned seen;
      bit ok;
      seen = data[b*8+:8];
      bytes_checked++;
      if (is_settled) begin
        ok = (seen == settled[(line_off+b)*8+:8]);
        if (!ok) values = '{settled[(line_off+b)*8+:8]};
      end else begin
        model.byte_candidates(line, line_off + b, t.t_ax, valid_cycle, values);
        ok = 0;
        foreach (values[v]) if (values[v] == seen) ok = 1;
        if (values.size() > 1) ambiguous_bytes++;
      end
      if (!ok) begin
        string exp;
        mismatches++;
        exp = "";
        foreach (values[v]) exp = {exp, $sformatf(" %02h", values[v])};
        tb_error($sformatf(
                 "read data byte %010h: seen %02h, model allows%s (beat %0d of %s)",
                 {line, 6'b0} + line_off + b,
                 seen,
                 exp,
                 index,
                 t.describe()
                 ));
      end
    end
  endfunction

  function void read_done(hyd_axi_txn t);
    reads_checked++;
    model.read_end(t);
  endfunction

  function void write_done(hyd_axi_txn t);
    bit skip;
    writes_checked++;
    check_resp(t, "B", t.bresp, skip);
    model.write_end(t, t.t_b);
  endfunction
endclass
