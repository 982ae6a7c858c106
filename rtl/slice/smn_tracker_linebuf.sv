// Line buffers of the trackers of one slice, and their path to the array
//
// The line buffers sit in one 1R1W RAM, two rows per tracker. A tracker's
// line write is granted round robin in two levels, read out as beat 0 then
// beat 1, and queued with both beats for the data array. A new line starts
// only while the output queue has a slot for it.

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
  localparam int unsigned WriteSlots = 2;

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
  typedef struct packed {
    logic [TrackerBits-1:0] tracker;
    data_write_t            info;
  } line_write_t;

  line_write_t [   TRACKERS-1:0] line_write;
  line_write_t                   next_write;
  logic        [   TRACKERS-1:0] unused_write_pending;
  logic                          write_slot;
  logic                          write_start;
  logic                          write_start_any;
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

  for (genvar t = 0; t < TRACKERS; t++) begin : g_line_write
    assign line_write[t] = '{tracker: TrackerBits'(unsigned'(t)), info: write_i[t]};
  end

  assign write_slot = !stage1_valid_q && (32'(queue_count) + 32'(stage2_valid_q) < WriteSlots);

  // A tracker is issued only when its line starts to be read out, as the
  // flows expect of the write's grant
  smn_tracker_port #(
      .T            (line_write_t),
      .N            (TRACKERS),
      .ISSUE_AT_TAKE(1'b1)
  ) u_write_port (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(write_request_i),
      .urgent_i ('0),
      .block_i  ('0),
      .data_i   (line_write),
      .issued_o (write_issued_o),
      .pending_o(unused_write_pending),
      .queued_o (),
      .valid_o  (write_start_any),
      .data_o   (next_write),
      .ready_i  (write_slot)
  );

  assign write_start = write_slot && write_start_any;

  assign linebuf_re = write_start || stage1_valid_q;
  assign linebuf_raddr = stage1_valid_q ? {stage1_tracker_q, 1'b1} : {next_write.tracker, 1'b0};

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
      stage1_tracker_q <= next_write.tracker;
      stage1_info_q <= next_write.info;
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
