// Line buffers of the trackers of one slice, and their path to the array
//
// The line buffers sit in one 1R1W RAM, two rows per tracker. A tracker's
// line write is granted round robin, read out as beat 0 then beat 1, and
// queued with both beats for the data array. A new line starts only while the
// output queue has a slot for it.

`include "smn_assert.svh"

module smn_tracker_linebuf
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // Beat into a line buffer
    input logic        we_i,
    input tracker_id_t tracker_i,
    input logic        beat_i,
    input beat_t       wdata_i,

    // Line writes asked for by the trackers
    input  logic        [TRACKERS-1:0] write_request_i,
    input  data_write_t [TRACKERS-1:0] write_i,
    output logic        [TRACKERS-1:0] write_issued_o,

    // Toward the data array
    output logic        data_write_valid_o,
    output data_write_t data_write_o,
    input  logic        data_write_ready_i
);

  localparam int unsigned TrackerBits = (TRACKERS > 1) ? unsigned'($clog2(TRACKERS)) : 1;
  localparam int unsigned RowW = TrackerBits + 1;
  localparam int unsigned Slots = 1 << TrackerBits;
  localparam int unsigned WriteSlots = 2;

  // Padded view, so that a read by a tracker index never passes the last
  // entry
  data_write_t [Slots-1:0] write_at;

  for (genvar t = 0; t < Slots; t++) begin : g_view
    if (t < TRACKERS) begin : g_live
      assign write_at[t] = write_i[t];
    end else begin : g_pad
      assign write_at[t] = '0;
    end
  end

  logic             linebuf_re;
  logic  [RowW-1:0] linebuf_raddr;
  beat_t            linebuf_rdata;

  smn_ram_1r1w #(
      .WIDTH(BeatW),
      .DEPTH(TRACKERS * 2)
  ) u_linebuf (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i({tracker_i[TrackerBits-1:0], beat_i}),
      .wdata_i(wdata_i),
      .re_i   (linebuf_re),
      .raddr_i(linebuf_raddr),
      .rdata_o(linebuf_rdata)
  );

  // Read out, beat 0 then beat 1
  logic                          write_slot;
  logic                          write_start;
  logic        [   TRACKERS-1:0] write_grant;
  logic        [TrackerBits-1:0] write_index;
  logic                          write_any;
  logic                          stage1_valid_q;
  logic        [TrackerBits-1:0] stage1_tracker_q;
  data_write_t                   stage1_info_q;
  logic                          stage2_valid_q;
  data_write_t                   stage2_info_q;
  beat_t                         stage2_beat0_q;
  logic                          queue_full;
  logic                          queue_empty;
  logic        [            1:0] queue_count;
  data_write_t                   queue_in;
  logic                          queue_pop;

  assign write_slot = !stage1_valid_q && (32'(queue_count) + 32'(stage2_valid_q) < WriteSlots);

  smn_rr_arb #(
      .N(TRACKERS)
  ) u_write_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (write_request_i),
      .advance_i    (write_slot),
      .grant_o      (write_grant),
      .grant_index_o(write_index),
      .valid_o      (write_any)
  );

  assign write_start = write_slot && write_any;
  assign write_issued_o = write_slot ? write_grant : '0;

  assign linebuf_re = write_start || stage1_valid_q;
  assign linebuf_raddr = stage1_valid_q ? {stage1_tracker_q, 1'b1} : {write_index, 1'b0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
      stage2_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= write_start;
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_start) begin
      stage1_tracker_q <= write_index;
      stage1_info_q <= write_at[write_index];
    end
    if (stage1_valid_q) begin
      stage2_info_q  <= stage1_info_q;
      stage2_beat0_q <= linebuf_rdata;
    end
  end

  // Output queue
  always_comb begin
    queue_in = stage2_info_q;
    queue_in.data = stage2_info_q.blank ? '0 : {linebuf_rdata, stage2_beat0_q};
  end

  assign queue_pop = data_write_valid_o && data_write_ready_i;

  smn_fifo #(
      .T    (data_write_t),
      .DEPTH(WriteSlots)
  ) u_write_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (stage2_valid_q),
      .data_i (queue_in),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (data_write_o),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  assign data_write_valid_o = !queue_empty;

  `SMN_ASSERT(WriteQueueNoOverflow, stage2_valid_q |-> !queue_full || queue_pop)
  `SMN_ASSERT(WriteInRange, we_i |-> 32'(tracker_i) < TRACKERS)
  `SMN_ASSERT_VALID_KNOWN(WriteOutKnown, data_write_valid_o, data_write_o.tracker)
  `SMN_ASSERT(WriteHeld, data_write_valid_o && !data_write_ready_i |=> data_write_valid_o && $stable
                         (data_write_o))

endmodule
