// Line write encoding and data error injection
//
// The line of a tracker write, or the corrected line of a scrub rewrite, is
// encoded as SECDED(72,64) words before it enters its bank's write queue. An
// armed injection gives the next tracker write that writes the array a mask of
// the bits to invert in one word, which the bank applies on its way into the RAM.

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

    // Tracker write, and whether it is taken this cycle. Only the fields that go into the bank
    // are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input data_write_t        write_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic        [63:0] write_old_value_i,
    input logic               write_accept_i,

    // Scrub rewrite, which goes first
    input logic        scrub_push_i,
    input line_t       scrub_line_i,
    input set_t        scrub_set_i,
    input way_t        scrub_way_i,
    input tracker_id_t scrub_tracker_i,

    output logic       [      1:0][BeatCodeW-1:0] write_code_o,
    output data_flip_t                            write_flip_o,
    output data_read_t                            write_info_o,
    output logic                                  write_array_o,
    output logic                                  write_respond_o,
    output logic                                  write_error_o,
    output logic       [WordW-1:0]                write_old_value_o
);

  // The code in the write queue stays clean and only its RAM write takes the flip, because a
  // responding write answers from the data bits of its queue entry.
  logic                       inject_armed_q;
  logic                       inject_data_arm;
  logic       [WordCodeW-1:0] inject_mask;
  data_flip_t                 inject_flip_q;
  line_t                      encode_line;

  assign encode_line = scrub_push_i ? scrub_line_i : write_i.data;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_encode_beat
    for (genvar word = 0; word < Words; word++) begin : g_encode_word
      smn_secded_enc #(
          .DATA_W(WordW)
      ) u_encode (
          .data_i(encode_line[beat*BeatW+word*WordW+:WordW]),
          .code_o(write_code_o[beat][word*WordCodeW+:WordCodeW])
      );
    end
  end

  always_comb begin
    write_flip_o = inject_flip_q;
    if (scrub_push_i || !inject_armed_q || !write_i.write) begin
      write_flip_o.mask = '0;
    end
  end

  // The bits are decoded at the arm
  assign inject_mask = WordCodeW'(inject_flip_mask(
      WordCodeW, inject_i.bit_index, inject_i.kind == InjectDataDouble
  ));

  // A new arm replaces one that has not fired. A write accepted in the cycle of the arm still
  // takes the old one.
  assign inject_data_arm = inject_i.arm &&
      (inject_i.kind == InjectDataDouble || inject_i.kind == InjectDataSingle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_armed_q <= 1'b0;
      inject_flip_q  <= '0;
    end else if (inject_data_arm) begin
      inject_armed_q <= 1'b1;
      inject_flip_q  <= '{mask: inject_mask, word: inject_i.word, beat: inject_i.beat};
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

  logic inject_fires;
  assign inject_fires = inject_armed_q && write_accept_i && write_i.write;

  `SMN_ASSERT_KNOWN(ArmedKnown, {inject_armed_q, inject_flip_q})
  `SMN_ASSERT(InjectBitInWord, inject_data_arm |-> 32'(inject_i.bit_index) < WordCodeW)
  `SMN_ASSERT(InjectMaskWeight, inject_armed_q |-> $countones(inject_flip_q.mask) inside {1, 2})
  `SMN_COVER(InjectedSingle, inject_fires && $onehot(inject_flip_q.mask))
  `SMN_COVER(InjectedDouble, inject_fires && !$onehot(inject_flip_q.mask))
  `SMN_COVER(InjectedDataBit, inject_fires && inject_flip_q.mask[WordW-1:0] != '0)

endmodule
