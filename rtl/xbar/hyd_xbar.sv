// Request crossbar from the requester ports to the slices' request buffers
//
// Each port's line request goes to the slice named by the low bits of its
// hashed line, one register later. The port only sends with a credit for the
// right kind of entry (read or write) in the target slice bank, so nothing here
// can stall. Credits freed by the slices go back through one register as well.
module hyd_xbar #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [Cfg.NumReqPorts-1:0] port_req_valid_i,
    input hyd_pkg::hyd_line_req_t [Cfg.NumReqPorts-1:0] port_req_i,
    output logic [Cfg.NumReqPorts-1:0][Cfg.NumSlices-1:0][hyd_pkg::BanksPerSlice-1:0][hyd_pkg::NumReqKinds-1:0] port_credit_o,
    output logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_req_valid_o,
    output hyd_pkg::hyd_line_req_t [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0] slice_req_o,
    input logic [Cfg.NumSlices-1:0][Cfg.NumReqPorts-1:0][hyd_pkg::BanksPerSlice-1:0][hyd_pkg::NumReqKinds-1:0] slice_credit_i,
    output logic idle_o
);

  import hyd_pkg::*;

  localparam int unsigned NumPorts = Cfg.NumReqPorts;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned SliceSelWidth = $clog2(NumSlices);
  localparam int unsigned SliceIdxWidth = (NumSlices > 1) ? SliceSelWidth : 1;

  logic [NumPorts-1:0][SliceIdxWidth-1:0] target_slice;
  logic [NumSlices-1:0][NumPorts-1:0] valid_q;
  logic [NumPorts-1:0][LineMaskWidth-1:0] mask_q;
  logic [NumPorts-1:0][LineDataWidth-1:0] data_q;
  // Request fields that the issue stages decide on, held once per slice
  hyd_pkg::hyd_line_info_t [NumSlices-1:0][NumPorts-1:0] head_q;
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0] credit_q;

  // Slice select from the hashed line
  for (genvar port = 0; port < NumPorts; port++) begin : gen_target
    if (NumSlices > 1) begin : gen_select
      assign target_slice[port] = port_req_i[port].line[SliceSelWidth-1:0];
    end else begin : gen_single
      assign target_slice[port] = '0;
    end
  end

  // Request register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < NumSlices; slice++) begin
        for (int unsigned port = 0; port < NumPorts; port++) begin
          valid_q[slice][port] <= port_req_valid_i[port] &&
              (target_slice[port] == SliceIdxWidth'(slice));
        end
      end
    end
  end

  // Line data and byte mask are held once per port and fan out to every slice.
  // The fields that the issue stages decide on in the arrival cycle are held
  // once per slice, so that each copy can sit beside its slice. The attribute
  // keeps synthesis from joining the equal copies again.
  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < NumPorts; port++) begin
      if (port_req_valid_i[port]) begin
        mask_q[port] <= port_req_i[port].mask;
        data_q[port] <= port_req_i[port].data;
      end
    end
  end

  (* dont_touch = "true" *)
  always_ff @(posedge clk_i) begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        if (port_req_valid_i[port]) begin
          head_q[slice][port] <= hyd_pkg::line_info(port_req_i[port]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned slice = 0; slice < NumSlices; slice++) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        slice_req_o[slice][port] =
            hyd_pkg::line_req(head_q[slice][port], mask_q[port], data_q[port]);
      end
    end
  end

  assign slice_req_valid_o = valid_q;

  // Credit return register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          credit_q[port][slice] <= slice_credit_i[slice][port];
        end
      end
    end
  end

  assign port_credit_o = credit_q;
  assign idle_o = !(|valid_q) && !(|credit_q);

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  localparam int unsigned CreditWidth = $clog2(Cfg.ReqBufDepth + 1) + 1;

  // Credits as seen at the crossbar inputs: never below zero or above the depth
  logic [NumPorts-1:0][NumSlices-1:0][BanksPerSlice-1:0][NumReqKinds-1:0][CreditWidth-1:0]
      credit_count_q;
  logic [NumPorts-1:0] target_bank;
  logic [NumPorts-1:0] target_kind;
  logic [NumPorts-1:0][NumSlices-1:0] valid_by_port;

  for (genvar port = 0; port < NumPorts; port++) begin : gen_bank
    assign target_bank[port] = port_req_i[port].line[SliceSelWidth];
    assign target_kind[port] = port_req_i[port].write;
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_transpose
      assign valid_by_port[port][slice] = valid_q[slice][port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
            for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
              credit_count_q[port][slice][bank][kind] <= CreditWidth'(Cfg.ReqBufDepth);
            end
          end
        end
      end
    end else begin
      for (int unsigned port = 0; port < NumPorts; port++) begin
        for (int unsigned slice = 0; slice < NumSlices; slice++) begin
          for (int unsigned bank = 0; bank < BanksPerSlice; bank++) begin
            for (int unsigned kind = 0; kind < NumReqKinds; kind++) begin
              credit_count_q[port][slice][bank][kind] <= credit_count_q[port][slice][bank][kind]
                  + CreditWidth'(slice_credit_i[slice][port][bank][kind])
                  - CreditWidth'(port_req_valid_i[port]
                    && (target_slice[port] == SliceIdxWidth'(slice))
                    && (target_bank[port] == bank[0])
                    && (target_kind[port] == kind[0]));
            end
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : gen_port_checks
    for (genvar slice = 0; slice < NumSlices; slice++) begin : gen_slice_checks
      for (genvar bank = 0; bank < BanksPerSlice; bank++) begin : gen_bank_checks
        for (genvar kind = 0; kind < NumReqKinds; kind++) begin : gen_kind_checks
          assert property (port_req_valid_i[port]
              && (target_slice[port] == SliceIdxWidth'(slice))
              && (target_bank[port] == bank[0])
              && (target_kind[port] == kind[0])
              |-> credit_count_q[port][slice][bank][kind] != '0)
          else
            $error(
                "hyd_xbar: port %0d sent kind %0d to slice %0d bank %0d without credit",
                port,
                kind,
                slice,
                bank
            );
          assert property (credit_count_q[port][slice][bank][kind] <= CreditWidth'(Cfg.ReqBufDepth))
          else $error("hyd_xbar: more credits than buffer entries");
        end
      end
    end
    assert property ($onehot0(valid_by_port[port]))
    else $error("hyd_xbar: request routed to two slices");
  end
`endif

endmodule
