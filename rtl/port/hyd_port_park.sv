// Same-ID parking of reads to one line
//
// The slice may serve reads out of order, so a read whose ARID already has an
// older read outstanding to the same line waits here until that read's line has
// arrived, and only then goes to its slice. Each (ARID, line) keeps a
// tail entry, and a new read parks on the tail, so parked reads form a chain in
// AR order. Released reads are offered to the splitter's slots one at a time.
module hyd_port_park #(
    parameter hyd_pkg::hyd_cfg_t Cfg = hyd_pkg::HydArrayCfg,
    parameter int unsigned PortId = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [hyd_pkg::LineAddrWidth-1:0] check_line_i,
    input logic [hyd_pkg::ReqIdWidth-1:0] check_id_i,
    input logic own_valid_i,
    input logic [$clog2(Cfg.RobEntries)-1:0] own_idx_i,
    output logic park_o,
    input logic alloc_i,
    input logic [$clog2(Cfg.RobEntries)-1:0] alloc_idx_i,
    input hyd_pkg::hyd_line_req_t alloc_req_i,
    input logic [Cfg.RobEntries-1:0][hyd_pkg::ReqIdWidth-1:0] entry_id_i,
    input logic rd_line_valid_i,
    input logic [hyd_pkg::RobIdxWidth-1:0] rd_line_tag_i,
    output logic unpark_valid_o,
    output hyd_pkg::hyd_line_req_t unpark_req_o,
    input logic unpark_take_i
);

  import hyd_pkg::*;

  localparam int unsigned Entries = Cfg.RobEntries;
  localparam int unsigned IdxWidth = $clog2(Entries);

  // Fields a parked read needs to be sent later
  typedef struct packed {
    logic [AgeWidth-1:0] age;
    logic crit_beat;
    logic [PartIdWidth-1:0] part;
    logic stash;
    logic window_hit;
    logic [EventIdWidth-1:0] event_id;
  } parked_req_t;

  // Entry state. It stays after the reorder entry frees, which is harmless:
  // a freed entry has had its line, so it never makes a read park.
  logic [Entries-1:0][LineAddrWidth-1:0] line_q;
  logic [Entries-1:0] tail_q;
  logic [Entries-1:0] arrived_q;
  logic [Entries-1:0] parked_q;
  logic [Entries-1:0][IdxWidth-1:0] blocker_q;
  logic [Entries-1:0] pending_q;
  parked_req_t [Entries-1:0] fields_q;

  // Line of an entry in this cycle
  logic [IdxWidth-1:0] line_idx;

  assign line_idx = rd_line_tag_i[IdxWidth-1:0];

  // Match against the tails, beside the window match
  logic [Entries-1:0] other_match;
  logic own_match;
  logic [IdxWidth-1:0] match_idx;
  logic [IdxWidth-1:0] blocker;
  logic blocked;

  always_comb begin
    match_idx = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      other_match[e] = tail_q[e] && (line_q[e] == check_line_i) && (entry_id_i[e] == check_id_i) &&
          !(own_valid_i && (own_idx_i == IdxWidth'(e)));
      if (other_match[e]) begin
        match_idx = IdxWidth'(e);
      end
    end
    own_match = own_valid_i && tail_q[own_idx_i] && (line_q[own_idx_i] == check_line_i);
  end

  // A WRAP burst that comes back to its first line waits with its first piece
  // rather than for it, because AXI does not order the pieces of one burst.
  always_comb begin
    if (own_match) begin
      blocker = blocker_q[own_idx_i];
      blocked = parked_q[own_idx_i];
    end else begin
      blocker = match_idx;
      blocked = (|other_match) && !arrived_q[match_idx];
    end
  end

  assign park_o = blocked && !(rd_line_valid_i && (line_idx == blocker));

  // Entry updates
  logic [Entries-1:0] release_entry;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      release_entry[e] = parked_q[e] && rd_line_valid_i && (blocker_q[e] == line_idx);
    end
  end

  // Offer register, fed round robin from the released reads
  logic offer_valid_q;
  logic [IdxWidth-1:0] offer_idx_q;
  logic [Entries-1:0] upper;
  logic [Entries-1:0] pending_upper;
  logic [IdxWidth-1:0] next_idx;
  logic next_valid;
  logic offer_load;

  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      upper[e] = (IdxWidth'(e) > offer_idx_q);
    end
    pending_upper = pending_q & upper;
    next_idx = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (pending_q[e]) begin
        next_idx = IdxWidth'(e);
      end
    end
    for (int e = Entries - 1; e >= 0; e--) begin
      if (pending_upper[e]) begin
        next_idx = IdxWidth'(e);
      end
    end
    next_valid = |pending_q;
  end

  assign offer_load = next_valid && (!offer_valid_q || unpark_take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
      tail_q <= '0;
      arrived_q <= '0;
      parked_q <= '0;
      blocker_q <= '0;
      pending_q <= '0;
      offer_valid_q <= 1'b0;
      offer_idx_q <= '0;
    end else begin
      if (rd_line_valid_i) begin
        arrived_q[line_idx] <= 1'b1;
      end

      for (int unsigned e = 0; e < Entries; e++) begin
        if (release_entry[e]) begin
          parked_q[e]  <= 1'b0;
          pending_q[e] <= 1'b1;
        end
      end

      if (offer_load) begin
        offer_idx_q <= next_idx;
        pending_q[next_idx] <= 1'b0;
      end
      if (offer_load || unpark_take_i) begin
        offer_valid_q <= offer_load;
      end

      // The new read takes over the tail of its line
      if (alloc_i) begin
        if (own_match) begin
          tail_q[own_idx_i] <= 1'b0;
        end
        for (int unsigned e = 0; e < Entries; e++) begin
          if (other_match[e]) begin
            tail_q[e] <= 1'b0;
          end
        end
        line_q[alloc_idx_i] <= check_line_i;
        tail_q[alloc_idx_i] <= 1'b1;
        arrived_q[alloc_idx_i] <= 1'b0;
        parked_q[alloc_idx_i] <= park_o;
        blocker_q[alloc_idx_i] <= blocker;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i && park_o) begin
      fields_q[alloc_idx_i].age <= alloc_req_i.age;
      fields_q[alloc_idx_i].crit_beat <= alloc_req_i.crit_beat;
      fields_q[alloc_idx_i].part <= alloc_req_i.part;
      fields_q[alloc_idx_i].stash <= alloc_req_i.stash;
      fields_q[alloc_idx_i].window_hit <= alloc_req_i.window_hit;
      fields_q[alloc_idx_i].event_id <= alloc_req_i.event_id;
    end
  end

  // Released read
  always_comb begin
    unpark_req_o = '0;
    unpark_req_o.write = 1'b0;
    unpark_req_o.line = line_q[offer_idx_q];
    unpark_req_o.port = PortIdWidth'(PortId);
    unpark_req_o.tag = RobIdxWidth'(offer_idx_q);
    unpark_req_o.age = fields_q[offer_idx_q].age;
    unpark_req_o.crit_beat = fields_q[offer_idx_q].crit_beat;
    unpark_req_o.part = fields_q[offer_idx_q].part;
    unpark_req_o.stash = fields_q[offer_idx_q].stash;
    unpark_req_o.window_hit = fields_q[offer_idx_q].window_hit;
    unpark_req_o.event_id = fields_q[offer_idx_q].event_id;
  end

  assign unpark_valid_o = offer_valid_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // One tail per ARID and line
  assert property ($onehot0(other_match))
  else $error("hyd_port_park: two tails for one ARID and line");
  assert property (own_match |-> !(|other_match))
  else $error("hyd_port_park: own piece and another read both hold the tail");

  // Parking and release
  assert property (alloc_i |-> !parked_q[alloc_idx_i] && !pending_q[alloc_idx_i] &&
                   !(offer_valid_q && offer_idx_q == alloc_idx_i))
  else $error("hyd_port_park: entry reused while parked or waiting to be sent");
  assert property (park_o && alloc_i |-> blocker != alloc_idx_i)
  else $error("hyd_port_park: read parked on itself");
  assert property (rd_line_valid_i |-> !parked_q[line_idx] && !pending_q[line_idx])
  else $error("hyd_port_park: line for a read that was never sent");
  assert property (rd_line_valid_i |-> !arrived_q[line_idx])
  else $error("hyd_port_park: second line for one read");
  assert property (unpark_take_i |-> offer_valid_q)
  else $error("hyd_port_park: released read taken while none is offered");
  assert property (offer_valid_q && !unpark_take_i |=> offer_valid_q && $stable(offer_idx_q))
  else $error("hyd_port_park: offered read changed before it was taken");
  assert property (offer_valid_q |-> !parked_q[offer_idx_q] && !pending_q[offer_idx_q])
  else $error("hyd_port_park: offered read still parked");
`endif

endmodule
