// Bring-up and idle latency tests

class hyd_test_smoke extends hyd_test_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn first_rd[NumReq];
    hyd_axi_txn first_wr[NumReq];
    hyd_axi_txn list[$];

    // Queued during reset, so each is offered in the first cycle the port accepts
    for (int p = 0; p < NumReq; p++) begin
      first_rd[p] = line_read(p, fp.hot_base + 40'h1000 * p);
      first_wr[p] = line_write(p, fp.hot_base + 40'h1000 * p + 40'h40);
    end
    wait_ready();
    tb_measure("init_cycles", real'(env.req[0].first_accept - env.reset_release), "cycles");
    for (int p = 0; p < NumReq; p++) begin
      env.wait_txn(first_rd[p]);
      env.wait_txn(first_wr[p]);
      if (first_rd[p].t_ax != env.req[p].first_accept) begin
        tb_error($sformatf(
                 "port %0d: first read accepted in cycle %0d, port accepted from %0d",
                 p,
                 first_rd[p].t_ax,
                 env.req[p].first_accept
                 ));
      end
      if (first_wr[p].t_ax != env.req[p].first_accept) begin
        tb_error($sformatf(
                 "port %0d: first write accepted in cycle %0d, port accepted from %0d",
                 p,
                 first_wr[p].t_ax,
                 env.req[p].first_accept
                 ));
      end
    end

    // Full lines, narrow beats and reads back on every port
    for (int p = 0; p < NumReq; p++) begin
      addr_t a;
      a = fp.hot_base + 40'h4000 + 40'h200 * p;
      list.push_back(line_write(p, a, 2));
      list.push_back(partial_write(p, a + 40'h48, 8));
      wait_all(list);
      list.push_back(line_read(p, a, 2));
      list.push_back(line_read((p + 1) % NumReq, a));
      begin
        hyd_axi_txn t;
        t = new();
        t.write = 0;
        t.addr = a + 40'h43;
        t.size = 0;
        t.burst = BurstIncr;
        t.len = 12;
        t.id = 3;
        env.req[p].push(t);
        list.push_back(t);
      end
      wait_all(list);
    end

    // A few random bursts of every kind
    for (int i = 0; i < 40; i++) env.req[i%NumReq].push(random_txn(chance(50)));
  endtask
endclass

// Requests held valid from reset on are accepted in the first cycle the ports accept
class hyd_test_reset_first_access extends hyd_test_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    hyd_axi_txn rd[NumReq];
    hyd_axi_txn wr[NumReq];
    for (int p = 0; p < NumReq; p++) begin
      rd[p] = line_read(p, fp.cold_base + 40'h1_0000 * p);
      wr[p] = line_write(p, fp.cold_base + 40'h1_0000 * p + 40'h2000);
    end
    wait_ready();
    for (int p = 0; p < NumReq; p++) begin
      env.wait_txn(rd[p]);
      env.wait_txn(wr[p]);
      if (rd[p].t_ax != env.req[p].first_accept || wr[p].t_ax != env.req[p].first_accept) begin
        tb_error($sformatf(
                 "port %0d: first read in cycle %0d, first write in %0d, port accepted from %0d",
                 p,
                 rd[p].t_ax,
                 wr[p].t_ax,
                 env.req[p].first_accept
                 ));
      end
      if (!env.dram.line_was_fetched(rd[p].first_line(), rd[p].t_ax)) begin
        tb_error($sformatf("port %0d: the first read after reset did not miss", p));
      end
    end
    tb_measure("init_cycles", real'(env.req[0].first_accept - env.reset_release), "cycles");
  endtask
endclass

class hyd_test_idle_hit_latency extends hyd_test_base;
  function new(hyd_env e);
    super.new(e);
  endfunction

  task body();
    longint lat_min;
    longint lat_max;
    longint b_max;
    int unsigned count;
    lat_min = 1000;
    lat_max = 0;
    b_max   = 0;
    count   = 0;
    wait_ready();
    for (int p = 0; p < NumReq; p++) begin
      for (int s = 0; s < NumSlices; s++) begin
        for (int bank = 0; bank < BanksPerSlice; bank++) begin
          for (int narrow = 0; narrow < 2; narrow++) begin
            hyd_axi_txn w;
            hyd_axi_txn r;
            addr_t a;
            longint lat;
            a = addr_of(s, 64 + 2 * (p * 4 + narrow) + bank, 7 + p);
            w = line_write(p, a);
            env.wait_txn(w);
            if (w.t_b_valid - w.t_wlast > b_max) b_max = w.t_b_valid - w.t_wlast;
            env.wait_cycles(40);
            if (narrow == 0) begin
              r = line_read(p, a);
            end else begin
              r = new();
              r.write = 0;
              r.addr = a + 40'h24;
              r.size = 2;
              r.burst = BurstIncr;
              r.len = 0;
              r.id = 5;
              env.req[p].push(r);
            end
            env.wait_txn(r);
            lat = r.t_first_r - r.t_ax;
            count++;
            if (lat < lat_min) lat_min = lat;
            if (lat > lat_max) lat_max = lat;
            if (lat != IdleHitLatency) begin
              tb_error($sformatf(
                       "idle hit on port %0d slice %0d bank %0d: first R beat %0d cycles after AR, %0d expected",
                       p,
                       s,
                       bank,
                       lat,
                       IdleHitLatency
                       ));
            end
            env.wait_cycles(10);
          end
        end
      end
    end
    tb_measure("idle_hit_latency", real'(lat_max), "cycles");
    tb_measure("idle_hit_latency_min", real'(lat_min), "cycles");
    tb_measure("idle_hit_reads", real'(count), "reads");
    tb_measure("idle_write_b_after_wlast_max", real'(b_max), "cycles");
  endtask
endclass
