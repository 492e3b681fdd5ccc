// Classes of the crossbar and response-return testbench
package xbar_tb_pkg;

  import hyd_pkg::*;

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // A line request as the port sent it, with the cycle it was sent
  typedef struct {
    hyd_line_req_t request;
    int            cycle;
  } sent_req_t;

  class checker_base;
    int errors;
    function void fail(string message);
      errors++;
      if (errors <= 20) $display("ERROR: %s", message);
    endfunction
  endclass

  // Request side: ports send with credits, slices hold buffers and free them at random
  class request_model extends checker_base;
    int num_ports;
    int num_slices;
    int depth;
    int credits[int];
    sent_req_t in_flight[int][$];
    hyd_line_req_t buffers[int][$];
    int sent;
    int received;
    int send_percent = 60;
    int accept_percent = 40;

    function new(int ports, int slices, int buffer_depth);
      num_ports = ports;
      num_slices = slices;
      depth = buffer_depth;
      for (int p = 0; p < ports; p++)
        for (int s = 0; s < slices; s++)
          for (int b = 0; b < BanksPerSlice; b++)
            for (int k = 0; k < NumReqKinds; k++) credits[key(p, s, b, k)] = depth;
    endfunction

    function int key(int port, int slice, int bank, int kind);
      return ((port * MaxSlices + slice) * BanksPerSlice + bank) * NumReqKinds + kind;
    endfunction

    function int kind_of(hyd_line_req_t request);
      return request.write ? KindWrite : KindRead;
    endfunction

    function int slice_of(hyd_line_req_t request);
      return (num_slices > 1) ? int'(request.line[3:0]) % num_slices : 0;
    endfunction

    function int bank_of(hyd_line_req_t request);
      return int'(request.line[$clog2(num_slices)]);
    endfunction

    // A port sends only with a credit for the target buffer
    function bit next_request(int port, output hyd_line_req_t request);
      request.write = $urandom_range(0, 1);
      request.line = {$urandom, $urandom};
      request.port = PortIdWidth'(port);
      request.tag = $urandom;
      request.crit_beat = $urandom_range(0, 1);
      request.part = $urandom;
      request.stash = $urandom_range(0, 1);
      request.window_hit = $urandom_range(0, 1);
      request.event_id = $urandom;
      request.event_en = $urandom_range(0, 1);
      request.mask = {$urandom, $urandom};
      for (int word = 0; word < LineDataWidth / 32; word++) request.data[word*32+:32] = $urandom;
      if (!chance(send_percent)) return 0;
      return credits[key(port, slice_of(request), bank_of(request), kind_of(request))] > 0;
    endfunction

    function void on_send(int port, hyd_line_req_t request, int cycle);
      int k;
      k = key(port, slice_of(request), bank_of(request), kind_of(request));
      credits[k]--;
      in_flight[port*MaxSlices+slice_of(request)].push_back('{request: request, cycle: cycle});
      sent++;
    endfunction

    function void on_arrive(int slice, int port, hyd_line_req_t request, int cycle);
      sent_req_t expected;
      int bank;
      if (in_flight[port*MaxSlices+slice].size() == 0) begin
        fail($sformatf("slice %0d got a request from port %0d that was never sent", slice, port));
        return;
      end
      expected = in_flight[port*MaxSlices+slice].pop_front();
      if (expected.request != request) fail($sformatf("request payload changed, port %0d", port));
      if (cycle != expected.cycle + 1)
        fail($sformatf("request took %0d cycles", cycle - expected.cycle));
      bank = bank_of(request);
      buffers[key(port, slice, bank, kind_of(request))].push_back(request);
      if (buffers[key(port, slice, bank, kind_of(request))].size() > depth) begin
        fail($sformatf("request buffer overflow, port %0d slice %0d bank %0d kind %0d", port, slice,
                       bank, kind_of(request)));
      end
      received++;
    endfunction

    // Which buffer entries the slice frees this cycle
    function void free_entries(
        output logic [MaxSlices-1:0][MaxReqPorts-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] credit);
      credit = '0;
      for (int s = 0; s < num_slices; s++)
      for (int p = 0; p < num_ports; p++)
      for (int b = 0; b < BanksPerSlice; b++)
      for (int kind = 0; kind < NumReqKinds; kind++) begin
        int k;
        k = key(p, s, b, kind);
        if (buffers.exists(k) && buffers[k].size() > 0 && chance(accept_percent)) begin
          void'(buffers[k].pop_front());
          credit[s][p][b][kind] = 1'b1;
        end
      end
    endfunction

    function void on_credit(int port, int slice, int bank, int kind);
      credits[key(port, slice, bank, kind)]++;
      if (credits[key(port, slice, bank, kind)] > depth) fail("credit returned twice");
    endfunction

    function bit settled();
      foreach (in_flight[k]) if (in_flight[k].size() != 0) return 0;
      foreach (buffers[k]) if (buffers[k].size() != 0) return 0;
      foreach (credits[k]) if (credits[k] != depth) return 0;
      return 1;
    endfunction
  endclass

  // Return side: slices offer whole lines and acknowledges, ports check them
  class return_model extends checker_base;
    int num_ports;
    int num_slices;
    hyd_rd_line_t pending[int][$];
    hyd_rd_line_t expected[int][$];
    int wait_of[int];
    int last_slice[int];
    int max_wait;
    logic [RobIdxWidth-1:0] next_tag[int];
    hyd_wr_ack_t ack_expected[int][$];
    int lines;
    int acks;
    int order_checks;
    int line_percent = 30;
    int ack_percent = 30;

    function new(int ports, int slices);
      num_ports  = ports;
      num_slices = slices;
      max_wait   = 0;
      for (int p = 0; p < ports; p++) last_slice[p] = slices - 1;
    endfunction

    function int key(int slice, int port);
      return slice * MaxReqPorts + port;
    endfunction

    function void generate_traffic(bit enable);
      if (!enable) return;
      for (int s = 0; s < num_slices; s++)
      for (int p = 0; p < num_ports; p++) begin
        int k;
        k = key(s, p);
        if (!next_tag.exists(k)) next_tag[k] = '0;
        if (!pending.exists(k)) pending[k] = {};
        if (chance(line_percent) && pending[k].size() < 4) begin
          hyd_rd_line_t line;
          line.tag = next_tag[k];
          next_tag[k]++;
          line.err = chance(5) ? '1 : '0;
          for (int word = 0; word < LineDataWidth / 32; word++) line.data[word*32+:32] = $urandom;
          pending[k].push_back(line);
        end
      end
    endfunction

    // Each slice offers its oldest line for a port until the port takes it
    function void drive(output logic [MaxSlices-1:0][MaxReqPorts-1:0] valid,
                        output hyd_rd_line_t [MaxSlices-1:0][MaxReqPorts-1:0] line);
      valid = '0;
      line  = '0;
      for (int s = 0; s < num_slices; s++)
      for (int p = 0; p < num_ports; p++) begin
        int k;
        k = key(s, p);
        if (pending.exists(k) && pending[k].size() > 0) begin
          valid[s][p] = 1'b1;
          line[s][p]  = pending[k][0];
        end
      end
    endfunction

    // A port takes exactly one offered line, from the first offering slice after
    // the one it served last
    function void check_order(logic [MaxSlices-1:0][MaxReqPorts-1:0] valid,
                              logic [MaxSlices-1:0][MaxReqPorts-1:0] ready);
      for (int p = 0; p < num_ports; p++) begin
        int offers;
        int turn;
        offers = 0;
        turn   = -1;
        for (int step = 1; step <= num_slices; step++) begin
          int s;
          s = (last_slice[p] + step) % num_slices;
          if (valid[s][p]) begin
            offers++;
            if (turn < 0) turn = s;
          end
        end
        for (int s = 0; s < num_slices; s++) begin
          if (ready[s][p] != (s == turn)) begin
            fail($sformatf("port %0d: slice %0d ready %0d, slice %0d had the turn", p, s, ready[s][p],
                           turn));
          end
        end
        if (offers > 1) order_checks++;
        if (turn >= 0) last_slice[p] = turn;
      end
    endfunction

    function void on_ready(int slice, int port, bit ready, bit valid);
      int k;
      k = key(slice, port);
      if (!wait_of.exists(k)) wait_of[k] = 0;
      if (!valid) return;
      if (!ready) begin
        wait_of[k]++;
        if (wait_of[k] > max_wait) max_wait = wait_of[k];
        return;
      end
      wait_of[k] = 0;
      expected[port].push_back(pending[k].pop_front());
    endfunction

    // Port side, one cycle after the slice handed the line over
    function void check_line(int port, hyd_rd_line_t line);
      hyd_rd_line_t want;
      if (!expected.exists(port) || expected[port].size() == 0) begin
        fail($sformatf("port %0d got a line nobody sent", port));
        return;
      end
      want = expected[port].pop_front();
      if (line != want) begin
        fail($sformatf("port %0d: line tag %0d err %b, expected tag %0d err %b or other data", port,
                       line.tag, line.err, want.tag, want.err));
      end
      if (expected[port].size() != 0) fail($sformatf("port %0d took two lines in a cycle", port));
      lines++;
    endfunction

    function void check_no_line(int port);
      if (expected.exists(port) && expected[port].size() != 0) begin
        fail($sformatf("port %0d: a line taken from a slice never arrived", port));
        expected[port].delete();
      end
    endfunction

    function void drive_acks(bit enable, output logic [MaxSlices-1:0][MaxReqPorts-1:0] valid,
                             output hyd_wr_ack_t [MaxSlices-1:0][MaxReqPorts-1:0] ack);
      valid = '0;
      ack   = '0;
      if (!enable) return;
      for (int s = 0; s < num_slices; s++)
      for (int p = 0; p < num_ports; p++)
      if (chance(ack_percent)) begin
        valid[s][p]   = 1'b1;
        ack[s][p].tag = $urandom;
        ack[s][p].err = chance(5);
        ack_expected[key(s, p)].push_back(ack[s][p]);
      end
    endfunction

    function void check_ack(int port, int slice, hyd_wr_ack_t ack);
      int k;
      k = key(slice, port);
      if (ack_expected[k].size() == 0) begin
        fail("acknowledge nobody sent");
        return;
      end
      if (ack != ack_expected[k].pop_front()) fail("acknowledge tag, flag or order");
      acks++;
    endfunction

    function bit settled();
      foreach (pending[k]) if (pending[k].size() != 0) return 0;
      foreach (expected[k]) if (expected[k].size() != 0) return 0;
      foreach (ack_expected[k]) if (ack_expected[k].size() != 0) return 0;
      return 1;
    endfunction
  endclass

endpackage
