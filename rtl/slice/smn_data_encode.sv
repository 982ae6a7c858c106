// Line write encoding and data error injection
//
// The line of a tracker write, or the corrected line of a scrub rewrite, is
// encoded as SECDED(72,64) words before it enters its bank's write queue. An
// armed injection flips check bits of beat 0 word 0 of the next tracker write
// that writes the array, one for a single error and two for a double.

`include "smn_assert.svh"

module smn_data_encode
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    localparam int unsigned WordW     = 64,
    localparam int unsigned WordCodeW = 72,
    localparam int unsigned Words     = BeatW / WordW,
    localparam int unsigned BeatCodeW = Words * WordCodeW
) (
    input logic          clk_i,
    input logic          rst_ni,
    input slice_inject_t inject_i,

    // Tracker write, and whether it is taken this cycle
    input data_write_t        write_i,
    input logic        [63:0] write_old_value_i,
    input logic               write_accept_i,

    // Scrub rewrite, which goes first
    input logic        scrub_push_i,
    input line_t       scrub_line_i,
    input set_t        scrub_set_i,
    input way_t        scrub_way_i,
    input tracker_id_t scrub_tracker_i,

    output logic       [      1:0][BeatCodeW-1:0] write_code_o,
    output data_read_t                            write_info_o,
    output logic                                  write_array_o,
    output logic                                  write_respond_o,
    output logic                                  write_error_o,
    output logic       [WordW-1:0]                write_old_value_o
);

  // Injection flips check bits rather than data bits. The array then holds the error, while a
  // responding write, which answers from the data bits of its write queue entry, still returns
  // clean data.
  localparam int unsigned InjectBitLow = WordW;
  localparam int unsigned InjectBitHigh = WordW + 1;

  logic                       inject_armed_q;
  logic                       inject_double_q;
  logic                       inject_data_arm;
  line_t                      encode_line;
  logic  [1:0][BeatCodeW-1:0] encode_code;

  assign encode_line = scrub_push_i ? scrub_line_i : write_i.data;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_encode_beat
    for (genvar word = 0; word < Words; word++) begin : g_encode_word
      smn_secded_enc #(
          .DATA_W(WordW)
      ) u_encode (
          .data_i(encode_line[beat*BeatW+word*WordW+:WordW]),
          .code_o(encode_code[beat][word*WordCodeW+:WordCodeW])
      );
    end
  end

  always_comb begin
    write_code_o = encode_code;
    if (!scrub_push_i && inject_armed_q) begin
      write_code_o[0][InjectBitLow]  = !encode_code[0][InjectBitLow];
      write_code_o[0][InjectBitHigh] = encode_code[0][InjectBitHigh] ^ inject_double_q;
    end
  end

  // A new arm replaces one that has not fired. A write accepted in the cycle of the arm still
  // takes the old one.
  assign inject_data_arm = inject_i.arm &&
      (inject_i.kind == InjectDataDouble || inject_i.kind == InjectDataSingle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q  <= 1'b0;
      inject_double_q <= 1'b0;
    end else if (inject_data_arm) begin
      inject_armed_q  <= 1'b1;
      inject_double_q <= (inject_i.kind == InjectDataDouble);
    end else if (write_accept_i && write_i.write) begin
      inject_armed_q <= 1'b0;
    end
  end

  // What the bank queues beside the code
  always_comb begin
    write_info_o = '0;
    if (scrub_push_i) begin
      write_info_o.set = scrub_set_i;
      write_info_o.way = scrub_way_i;
      write_info_o.tracker = scrub_tracker_i;
      write_info_o.dest = DestScrub;
      write_array_o = 1'b1;
      write_respond_o = 1'b0;
      write_error_o = 1'b0;
      write_old_value_o = '0;
    end else begin
      write_info_o.set = write_i.set;
      write_info_o.way = write_i.way;
      write_info_o.tracker = write_i.tracker;
      write_info_o.header = write_i.header;
      write_info_o.dest = write_i.respond ? DestResponse : DestLineBuffer;
      write_array_o = write_i.write;
      write_respond_o = write_i.respond;
      write_error_o = write_i.error;
      write_old_value_o = write_i.atomic.valid ? write_old_value_i : '0;
    end
  end

  `SMN_ASSERT_KNOWN(ArmedKnown, {inject_armed_q, inject_double_q})
  `SMN_COVER(InjectedSingle, inject_armed_q && !inject_double_q && write_accept_i && write_i.write)
  `SMN_COVER(InjectedDouble, inject_armed_q && inject_double_q && write_accept_i && write_i.write)

endmodule
