// Retirement bound checker for smn_tracker_entry, used by the proof

// We count the cycles from an allocation to the release of the line locks,
// and that count must stay within H of the specification, with S and A at
// their cap of the timeout plus two. The final message is queued by then, so
// a wait of the agent on its ready after the release is not counted. Nor are
// the cycles from queuing a DBIDResp, a Comp in E or a line for the
// requester to its take at the agent's port.
module smn_tracker_entry_check
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 2,
    parameter int unsigned READ_CYCLES = 3,
    parameter int unsigned WRITE_CYCLES = 3,
    parameter int unsigned ARRAY_WAIT = 3
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic        [15:0] timeout_i,
    input logic               alloc_i,
    input logic               free_o,
    input logic               release_request_o,
    input logic               release_issued_i,
    input logic               rsp_request_o,
    input slice_rsp_t         rsp_o,
    input logic               data_queued_i,
    input taken_t             rsp_taken_i,
    input rdat_taken_t        rdat_taken_i
);

  localparam int unsigned PassWait = 5 * TRACKERS;
  localparam int unsigned PortWait = 6 * TRACKERS;
  localparam int unsigned CountWidth = 12;

  // Bound H
  logic [CountWidth-1:0] hold_bound;

  assign hold_bound = CountWidth'(2 * (6 + PassWait) + READ_CYCLES + WRITE_CYCLES
      + 5 * (32'(timeout_i) + 2) + ARRAY_WAIT + PortWait + 8);

  // Messages that ask for an answer, queued and not yet taken
  logic rsp_take;
  logic data_take;
  logic rsp_wait_q;
  logic data_wait_q;

  assign rsp_take = rsp_taken_i.valid && rsp_taken_i.tracker == '0;
  assign data_take = rdat_taken_i.valid && !rdat_taken_i.stash && rdat_taken_i.tracker == '0 &&
      rdat_taken_i.txn_id == rsp_o.rsp.txn_id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_wait_q  <= 1'b0;
      data_wait_q <= 1'b0;
    end else if (alloc_i) begin
      rsp_wait_q  <= 1'b0;
      data_wait_q <= 1'b0;
    end else begin
      if (rsp_take) begin
        rsp_wait_q <= 1'b0;
      end else if (rsp_request_o &&
                   (rsp_o.rsp.kind == RspDbidResp || rsp_o.rsp.state == PrivE)) begin
        rsp_wait_q <= 1'b1;
      end
      if (data_take) begin
        data_wait_q <= 1'b0;
      end else if (data_queued_i) begin
        data_wait_q <= 1'b1;
      end
    end
  end

  // Cycles since the allocation
  logic                  busy_q;
  logic [CountWidth-1:0] cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q   <= 1'b0;
      cycles_q <= '0;
    end else if (alloc_i) begin
      busy_q   <= 1'b1;
      cycles_q <= CountWidth'(1);
    end else if (release_issued_i) begin
      busy_q   <= 1'b0;
      cycles_q <= '0;
    end else if (busy_q && cycles_q != '1 && !rsp_wait_q && !data_wait_q) begin
      cycles_q <= cycles_q + CountWidth'(1);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q || cycles_q <= hold_bound);

  // A flow runs through to its release
  cover property (@(posedge clk_i) disable iff (!rst_ni) busy_q && release_issued_i);

  // A flow of at least 30 cycles
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      busy_q && release_issued_i && cycles_q >= CountWidth'(30));

  logic unused_ports;
  assign unused_ports = ^{free_o, release_request_o, rsp_o};

endmodule
