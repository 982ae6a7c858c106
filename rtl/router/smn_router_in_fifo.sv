// Inbound network with one FIFO per port, used for WDAT and SRSP
//
// The head of each port FIFO names its slice. Every slice grants one port a
// cycle, round robin among the heads addressed to it, and the granted entry
// crosses to the slice in the next cycle, read straight from the port FIFO's
// storage. Traffic on these channels only answers requests the slice made,
// so a head never waits long for its slice and head-of-line blocking costs
// little.

`include "smn_assert.svh"

module smn_router_in_fifo
  import smn_pkg::*;
#(
    parameter type T = logic,
    parameter int unsigned NUM_PORTS = NumAgents,
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned DEPTH = 8,
    localparam int unsigned PortW = $clog2(NUM_PORTS),
    localparam int unsigned EntryW = $clog2(DEPTH),
    localparam int unsigned CountW = $clog2(DEPTH + 1),
    localparam int unsigned SliceFifoDepth = 3,
    localparam int unsigned AvailW = $clog2(SliceFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // Agents
    input  logic      [NUM_PORTS-1:0] valid_i,
    input  T          [NUM_PORTS-1:0] data_i,
    input  slice_id_t [NUM_PORTS-1:0] slice_i,
    output logic      [NUM_PORTS-1:0] credit_o,
    output logic      [NUM_PORTS-1:0] drop_o,
    output slice_id_t [NUM_PORTS-1:0] drop_slice_o,

    // Slices
    output logic [NUM_SLICES-1:0]            slice_valid_o,
    output T     [NUM_SLICES-1:0]            slice_data_o,
    output logic [NUM_SLICES-1:0][PortW-1:0] slice_port_o,
    input  logic [NUM_SLICES-1:0]            slice_ready_i
);

  typedef struct packed {
    T                 data;
    logic [PortW-1:0] port;
  } slice_entry_t;

  function automatic logic [EntryW-1:0] next_entry(logic [EntryW-1:0] entry);
    return (entry == EntryW'(DEPTH - 1)) ? '0 : entry + 1'b1;
  endfunction

  // Port FIFOs
  T [NUM_PORTS-1:0][DEPTH-1:0] storage_q;
  slice_id_t [NUM_PORTS-1:0][DEPTH-1:0] target_q;
  logic [NUM_PORTS-1:0][EntryW-1:0] read_ptr_q, write_ptr_q, transfer_ptr_q;
  logic [NUM_PORTS-1:0][CountW-1:0] count_q;
  logic [NUM_PORTS-1:0] head_valid;
  slice_id_t [NUM_PORTS-1:0] head_slice;
  logic [NUM_PORTS-1:0] port_pop;
  logic [NUM_PORTS-1:0] port_grant;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign head_valid[p] = (count_q[p] != '0);
    assign head_slice[p] = target_q[p][read_ptr_q[p]];

    // A beat for a slice that this build does not have is dropped so that
    // the port keeps moving. It is a protocol error of the agent, which the
    // router reports to the monitor.
    assign drop_o[p] = head_valid[p] && (32'(head_slice[p]) >= NUM_SLICES);
    assign drop_slice_o[p] = head_slice[p];
    assign port_pop[p] = port_grant[p] || drop_o[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_ptr_q[p] <= '0;
        write_ptr_q[p] <= '0;
        transfer_ptr_q[p] <= '0;
        count_q[p] <= '0;
      end else begin
        if (valid_i[p]) begin
          write_ptr_q[p] <= next_entry(write_ptr_q[p]);
        end
        if (port_pop[p]) begin
          read_ptr_q[p] <= next_entry(read_ptr_q[p]);
        end
        if (port_grant[p]) begin
          transfer_ptr_q[p] <= read_ptr_q[p];
        end
        count_q[p] <= count_q[p] + CountW'(valid_i[p]) - CountW'(port_pop[p]);
      end
    end

    // A popped entry is read once more in the next cycle; its slot is only
    // written again after its credit has gone back to the agent
    always_ff @(posedge clk_i) begin
      if (valid_i[p]) begin
        storage_q[p][write_ptr_q[p]] <= data_i[p];
        target_q[p][write_ptr_q[p]]  <= slice_i[p];
      end
    end

    smn_router_credit #(
        .DEPTH   (DEPTH),
        .MAX_FREE(1)
    ) u_credit (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .enable_i    (init_done_i),
        .transfer_i  (valid_i[p]),
        .free_count_i(port_pop[p]),
        .occupancy_i (count_q[p]),
        .credit_o    (credit_o[p])
    );

    `SMN_ASSERT_VALID_KNOWN(DataKnown, valid_i[p], data_i[p])
    `SMN_ASSERT_VALID_KNOWN(SliceKnown, valid_i[p], slice_i[p])
    `SMN_ASSERT(PortOverflow, valid_i[p] |-> (count_q[p] != CountW'(DEPTH)) || port_pop[p])
    `SMN_ASSERT(DropNeverGranted, !(drop_o[p] && port_grant[p]))
  end

  // Slice grants
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] request, winner;
  logic [NUM_SLICES-1:0][PortW-1:0] winner_index;
  logic [NUM_SLICES-1:0] grant;
  logic [NUM_SLICES-1:0][AvailW-1:0] avail_q;
  logic [NUM_SLICES-1:0] slice_pop;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_alloc
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_request
      assign request[s][p] = head_valid[p] && (head_slice[p] == slice_id_t'(s))
          && (avail_q[s] != '0);
    end

    smn_rr_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .req_i        (request[s]),
        .advance_i    (grant[s]),
        .grant_o      (winner[s]),
        .grant_index_o(winner_index[s]),
        .valid_o      (grant[s])
    );
  end

  always_comb begin
    port_grant = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      port_grant |= winner[s];
    end
  end

  // Traversal into the slice FIFOs
  logic [NUM_SLICES-1:0] lane_valid_q;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] lane_select_q;
  logic [NUM_SLICES-1:0][PortW-1:0] lane_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
      lane_select_q <= '0;
      lane_port_q <= '0;
      avail_q <= {NUM_SLICES{AvailW'(SliceFifoDepth)}};
    end else begin
      lane_valid_q <= grant;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        avail_q[s] <= avail_q[s] - AvailW'(grant[s]) + AvailW'(slice_pop[s]);
        if (grant[s]) begin
          lane_select_q[s] <= winner[s];
          lane_port_q[s]   <= winner_index[s];
        end
      end
    end
  end

  // The head of each slice FIFO sits in its own register so that the slice
  // port is driven straight from flops; the entries behind it wait in a body
  // one shorter. The slice's ready comes late, so an arriving entry is
  // written into the body whether or not it goes on to the head, and the
  // ready only moves the body's count and the head register.
  localparam int unsigned BodyDepth = SliceFifoDepth - 1;
  localparam int unsigned BodyPtrW = $clog2(BodyDepth);
  localparam int unsigned BodyCountW = $clog2(BodyDepth + 1);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_out
    slice_entry_t lane_entry, head_q;
    slice_entry_t [BodyDepth-1:0] body_q;
    logic [BodyPtrW-1:0] body_read_q, body_write;
    logic [BodyCountW-1:0] body_count_q, body_count_ready, body_count_stalled;
    logic head_valid_q, head_load, body_empty, body_pop;

    always_comb begin
      lane_entry.data = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        lane_entry.data |= lane_select_q[s][p] ? storage_q[p][transfer_ptr_q[p]] : '0;
      end
      lane_entry.port = lane_port_q[s];
    end

    assign body_empty = (body_count_q == '0);
    assign body_write = BodyPtrW'((32'(body_read_q) + 32'(body_count_q)) % BodyDepth);
    assign head_load  = !head_valid_q || slice_ready_i[s];
    assign body_pop   = head_load && !body_empty;

    // The ready comes late from the slice, so the body's count is formed
    // for both of its values and the ready only selects one
    always_comb begin
      body_count_ready   = body_count_q;
      body_count_stalled = body_count_q;
      if (!body_empty) begin
        body_count_ready = body_count_q - 1'b1;
      end
      if (lane_valid_q[s]) begin
        body_count_ready = body_count_ready + BodyCountW'(!body_empty);
      end
      if (head_valid_q) begin
        body_count_stalled = body_count_q + BodyCountW'(lane_valid_q[s]);
      end else if (!body_empty) begin
        body_count_stalled = body_count_q - 1'b1 + BodyCountW'(lane_valid_q[s]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (lane_valid_q[s]) begin
        body_q[body_write] <= lane_entry;
      end
    end

    // The port has a valid flop of its own, because synthesis drove the
    // head's data enables from the port's net, too late for the slice. The
    // keep attribute stops synthesis from joining the two equal flops.
    (* keep *) logic port_valid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        port_valid_q <= 1'b0;
        body_read_q  <= '0;
        body_count_q <= '0;
      end else begin
        if (head_load) begin
          head_valid_q <= !body_empty || lane_valid_q[s];
          port_valid_q <= !body_empty || lane_valid_q[s];
        end
        if (body_pop) begin
          body_read_q <= BodyPtrW'((32'(body_read_q) + 1) % BodyDepth);
        end
        body_count_q <= slice_ready_i[s] ? body_count_ready : body_count_stalled;
      end
    end

    // Data needs no reset, it is only read behind head_valid_q
    always_ff @(posedge clk_i) begin
      if (head_load) begin
        head_q <= body_empty ? lane_entry : body_q[body_read_q];
      end
    end

    assign slice_valid_o[s] = port_valid_q;
    assign slice_data_o[s] = head_q.data;
    assign slice_port_o[s] = head_q.port;
    assign slice_pop[s] = head_valid_q && slice_ready_i[s];

    `SMN_ASSERT(RoomAccounted,
                (32'(avail_q[s]) + 32'(body_count_q) + 32'(head_valid_q) + 32'(lane_valid_q[s]))
                == SliceFifoDepth)
    `SMN_ASSERT(BodyNoOverflow, lane_valid_q[s] |-> 32'(body_count_q) < BodyDepth)
    `SMN_ASSERT(HeadBeforeBody, !head_valid_q |-> body_empty)
    `SMN_ASSERT(PortValidTracks, port_valid_q == head_valid_q)
    `SMN_ASSERT(SliceOutStable, slice_valid_o[s] && !slice_ready_i[s] |=> $stable(head_q))
    `SMN_ASSERT(SliceOutHeld, slice_valid_o[s] && !slice_ready_i[s] |=> slice_valid_o[s])
  end

  `SMN_ASSERT(PortOneGrant, $countones(port_grant) == $countones(grant))

endmodule
