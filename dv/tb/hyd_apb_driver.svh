// APB4 requester for the register port

class hyd_apb_driver;
  virtual hyd_apb_if vif;
  int unsigned max_wait = 20000;
  longint accesses;

  // Setup and access phases; sampled just before the edge like the AXI agents
  task automatic access (bit write, bit [ApbAddrWidth-1:0] addr, bit [ApbDataWidth-1:0] wdata,
                         output bit [ApbDataWidth-1:0] rdata, output bit err);
    hyd_apb_req_t q;
    int unsigned  waited;
    @(negedge vif.clk_i);
    q = '0;
    q.psel = 1'b1;
    q.pwrite = write;
    q.paddr = addr;
    q.pwdata = wdata;
    q.pstrb = write ? '1 : '0;
    vif.req = q;
    @(negedge vif.clk_i);
    q.penable = 1'b1;
    vif.req = q;
    waited = 0;
    forever begin
      #1.0;
      if (vif.rsp.pready) break;
      waited++;
      if (waited > max_wait) begin
        tb_error(
            $sformatf(
            "APB %s at %03h: no PREADY after %0d cycles", write ? "write" : "read", addr, waited));
        break;
      end
      @(negedge vif.clk_i);
    end
    rdata = vif.rsp.prdata;
    err   = vif.rsp.pslverr;
    accesses++;
    @(negedge vif.clk_i);
    vif.req = '0;
  endtask

  task automatic write(bit [ApbAddrWidth-1:0] addr, bit [ApbDataWidth-1:0] data,
                       bit expect_err = 0);
    bit [ApbDataWidth-1:0] unused;
    bit err;
    access (1, addr, data, unused, err);
    if (err != expect_err) begin
      tb_error($sformatf(
               "APB write %03h = %08h: PSLVERR %0d, expected %0d", addr, data, err, expect_err));
    end
  endtask

  task automatic read(bit [ApbAddrWidth-1:0] addr, output bit [ApbDataWidth-1:0] data,
                      input bit expect_err = 0);
    bit err;
    access (0, addr, '0, data, err);
    if (err != expect_err) begin
      tb_error($sformatf("APB read %03h: PSLVERR %0d, expected %0d", addr, err, expect_err));
    end
  endtask

  task automatic expect_read(bit [ApbAddrWidth-1:0] addr, bit [ApbDataWidth-1:0] value,
                             bit [ApbDataWidth-1:0] mask = '1);
    bit [ApbDataWidth-1:0] data;
    read(addr, data);
    if ((data & mask) != (value & mask)) begin
      tb_error($sformatf(
               "APB read %03h = %08h, expected %08h under mask %08h", addr, data, value, mask));
    end
  endtask
endclass
