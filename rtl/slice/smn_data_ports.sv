// Line buffer and writeback ports of the data array
//
// Beats for the trackers' line buffers and for the writeback buffer wait in
// small FIFOs. An operation takes both of its beats' places when it starts,
// so the banks see a credit count rather than the FIFO level. A writeback
// read also claims its writeback entry here, the cycle after it is accepted.

`include "smn_assert.svh"

module smn_data_ports
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned PORT_DEPTH = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the fields that the ports carry are read
    /* verilator lint_off UNUSEDSIGNAL */

    // Operations started on the two sinks; a scrub read uses the line sink
    // but not its port
    input logic       line_issue_i,
    input data_read_t line_issue_op_i,
    input logic       writeback_start_i,

    // Beats out of the decoders
    input logic       line_valid_i,
    input data_read_t line_op_i,
    input logic       line_beat_i,
    input beat_t      line_data_i,
    input logic       line_error_i,
    input logic       writeback_valid_i,
    input data_read_t writeback_op_i,
    input logic       writeback_beat_i,
    input beat_t      writeback_data_i,

    // Tracker reads accepted, for the writeback claim
    input logic       read_accept_i,
    input data_read_t read_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic line_room_o,
    output logic writeback_room_o,

    output logic           linebuf_write_valid_o,
    output linebuf_write_t linebuf_write_o,
    input  logic           linebuf_write_ready_i,
    output logic           wb_data_valid_o,
    output wb_data_t       wb_data_o,
    input  logic           wb_data_ready_i,
    output logic           wb_claim_valid_o,
    output wb_id_t         wb_claim_id_o
);

  localparam int unsigned PortCountW = $clog2(PORT_DEPTH + 1);

  logic line_push, line_pop, line_full, line_empty;
  linebuf_write_t line_beat;
  logic writeback_push, writeback_pop, writeback_full, writeback_empty;
  wb_data_t writeback_beat;
  logic [PortCountW-1:0] line_count, writeback_count;
  logic [PortCountW-1:0] line_credit_q, writeback_credit_q;
  logic line_start;

  // Line buffer port
  assign line_push = line_valid_i && line_op_i.dest != DestScrub;
  assign line_beat.tracker = line_op_i.tracker;
  assign line_beat.beat = line_beat_i;
  assign line_beat.data = line_data_i;
  assign line_beat.error = line_error_i;

  smn_fifo #(
      .T    (linebuf_write_t),
      .DEPTH(PORT_DEPTH)
  ) u_line_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (line_push),
      .data_i (line_beat),
      .full_o (line_full),
      .pop_i  (line_pop),
      .data_o (linebuf_write_o),
      .empty_o(line_empty),
      .count_o(line_count)
  );

  assign linebuf_write_valid_o = !line_empty;
  assign line_pop = !line_empty && linebuf_write_ready_i;

  // Writeback port
  assign writeback_push = writeback_valid_i;
  assign writeback_beat.wb_id = writeback_op_i.wb_id;
  assign writeback_beat.beat = writeback_beat_i;
  assign writeback_beat.data = writeback_data_i;

  smn_fifo #(
      .T    (wb_data_t),
      .DEPTH(PORT_DEPTH)
  ) u_writeback_port (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (writeback_push),
      .data_i (writeback_beat),
      .full_o (writeback_full),
      .pop_i  (writeback_pop),
      .data_o (wb_data_o),
      .empty_o(writeback_empty),
      .count_o(writeback_count)
  );

  assign wb_data_valid_o = !writeback_empty;
  assign writeback_pop   = !writeback_empty && wb_data_ready_i;

  // A writeback read claims its entry the cycle after it is accepted, which is before the
  // tracker can commit the entry. Snoop data that came in anyway (a core that sent its data but
  // never answered the snoop) must not be written to memory in place of the array's beats.
  logic   wb_claim_valid_q;
  wb_id_t wb_claim_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_claim_valid_q <= 1'b0;
      wb_claim_id_q <= '0;
    end else begin
      wb_claim_valid_q <= read_accept_i && read_i.dest == DestWriteback;
      if (read_accept_i) begin
        wb_claim_id_q <= read_i.wb_id;
      end
    end
  end

  assign wb_claim_valid_o = wb_claim_valid_q;
  assign wb_claim_id_o = wb_claim_id_q;

  // Both beats' places are taken when the operation starts
  assign line_start = line_issue_i && line_issue_op_i.dest != DestScrub;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_credit_q <= PortCountW'(PORT_DEPTH);
      writeback_credit_q <= PortCountW'(PORT_DEPTH);
    end else begin
      line_credit_q <= line_credit_q - (line_start ? PortCountW'(2'd2) : '0) + PortCountW'(line_pop);
      writeback_credit_q <= writeback_credit_q - (writeback_start_i ? PortCountW'(2'd2) : '0) +
          PortCountW'(writeback_pop);
    end
  end

  assign line_room_o = line_credit_q >= PortCountW'(2'd2);
  assign writeback_room_o = writeback_credit_q >= PortCountW'(2'd2);

  // Assertions
  `SMN_ASSERT(LinePortNoOverflow, line_push |-> !line_full)
  `SMN_ASSERT(WritebackPortNoOverflow, writeback_push |-> !writeback_full)
  `SMN_ASSERT(LineCreditBounded, 32'(line_credit_q) + 32'(line_count) <= PORT_DEPTH)
  `SMN_ASSERT(WritebackCreditBounded, 32'(writeback_credit_q) + 32'(writeback_count) <= PORT_DEPTH)
  `SMN_ASSERT(LinebufStable,
              linebuf_write_valid_o && !linebuf_write_ready_i |=> linebuf_write_valid_o && $stable
              (linebuf_write_o))
  `SMN_ASSERT(WbDataStable, wb_data_valid_o && !wb_data_ready_i |=> wb_data_valid_o && $stable
                            (wb_data_o))
  `SMN_ASSERT(ClaimIdInRange, wb_claim_valid_o |-> 32'(wb_claim_id_o) < WbEntries)
  `SMN_ASSERT_KNOWN(ClaimValidKnown, wb_claim_valid_o)

endmodule
