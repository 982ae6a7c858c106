// Scrub of one data line at a time
//
// A scrub step reads its line through the line sink. When a beat needed
// correction and none was uncorrectable, we write the corrected line back
// through the write path, which takes no tracker write in that cycle. An
// uncorrectable beat is left as it is, so that later reads still see the
// error. The step's tracker gets its write completion from the bank after a
// rewrite, or from here otherwise.

`include "smn_assert.svh"

module smn_data_scrub
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    localparam int unsigned Banks = DataBanks,
    localparam int unsigned BankW = $clog2(Banks)
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the place of the operation and its tracker are read
    /* verilator lint_off UNUSEDSIGNAL */

    // Operation started on the line sink
    input logic       line_issue_i,
    input data_read_t line_issue_op_i,

    // Beats of the line sink out of the decoder
    input logic       line_valid_i,
    input data_read_t line_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       line_beat_i,
    input beat_t      line_data_i,
    input logic       line_corrected_i,
    input logic       line_uncorrectable_i,

    input logic [Banks-1:0] write_full_i,

    output logic idle_o,
    output logic push_o,
    output logic [BankW-1:0] bank_o,
    output line_t line_o,
    output set_t set_o,
    output way_t way_o,
    output tracker_id_t tracker_o,

    output logic done_o,
    input  logic done_clear_i
);

  typedef enum logic [1:0] {
    ScrubIdle,
    ScrubRead,
    ScrubRewrite,
    ScrubDone
  } scrub_state_e;

  scrub_state_e scrub_state_q;
  logic scrub_start, scrub_beat, scrub_last, scrub_push;
  logic scrub_fixed_q, scrub_bad_q;
  line_t                   scrub_line_q;
  set_t                    scrub_set_q;
  way_t                    scrub_way_q;
  tracker_id_t             scrub_tracker_q;
  logic        [BankW-1:0] scrub_bank;

  assign scrub_start = line_issue_i && line_issue_op_i.dest == DestScrub;
  assign scrub_beat  = line_valid_i && line_op_i.dest == DestScrub;
  assign scrub_last  = scrub_beat && line_beat_i;
  // Bank by set XOR way, as for every operation
  assign scrub_bank  = scrub_set_q[BankW-1:0] ^ scrub_way_q[BankW-1:0];
  assign scrub_push  = (scrub_state_q == ScrubRewrite) && !write_full_i[scrub_bank];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_state_q <= ScrubIdle;
      scrub_fixed_q <= 1'b0;
      scrub_bad_q <= 1'b0;
      scrub_set_q <= '0;
      scrub_way_q <= '0;
      scrub_tracker_q <= '0;
    end else begin
      case (scrub_state_q)
        ScrubIdle: begin
          if (scrub_start) begin
            scrub_state_q <= ScrubRead;
            scrub_fixed_q <= 1'b0;
            scrub_bad_q <= 1'b0;
            scrub_set_q <= line_issue_op_i.set;
            scrub_way_q <= line_issue_op_i.way;
            scrub_tracker_q <= line_issue_op_i.tracker;
          end
        end
        ScrubRead: begin
          if (scrub_beat) begin
            scrub_fixed_q <= scrub_fixed_q || line_corrected_i;
            scrub_bad_q   <= scrub_bad_q || line_uncorrectable_i;
          end
          if (scrub_last) begin
            if ((scrub_fixed_q || line_corrected_i) && !(scrub_bad_q || line_uncorrectable_i)) begin
              scrub_state_q <= ScrubRewrite;
            end else begin
              scrub_state_q <= ScrubDone;
            end
          end
        end
        ScrubRewrite: begin
          if (scrub_push) begin
            scrub_state_q <= ScrubIdle;
          end
        end
        default: begin
          if (done_clear_i) begin
            scrub_state_q <= ScrubIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (scrub_beat && !line_beat_i) begin
      scrub_line_q[0+:BeatW] <= line_data_i;
    end
    if (scrub_beat && line_beat_i) begin
      scrub_line_q[BeatW+:BeatW] <= line_data_i;
    end
  end

  assign idle_o = scrub_state_q == ScrubIdle;
  assign push_o = scrub_push;
  assign bank_o = scrub_bank;
  assign line_o = scrub_line_q;
  assign set_o = scrub_set_q;
  assign way_o = scrub_way_q;
  assign tracker_o = scrub_tracker_q;
  assign done_o = scrub_state_q == ScrubDone;

  `SMN_ASSERT(ScrubOneAtATime, scrub_start |-> scrub_state_q == ScrubIdle)
  `SMN_COVER(ScrubRewrites, scrub_push)

endmodule
