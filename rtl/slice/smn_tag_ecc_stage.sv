// SECDED for a tag row: decode in T2, encode in T4, final check bits in T5
//
// The code is linear, so the row is encoded in T4 before the victim is known
// and T5 only corrects the check bits for the two low data bits (the RRPV)
// that aging and insertion change. That keeps the encoder off the path from
// the late writeback decision to the bank's write data.

`include "smn_assert.svh"

module smn_tag_ecc_stage
  import smn_pkg::*;
#(
    parameter int unsigned DATA_W = 54,
    parameter int unsigned WORDS = 17,
    localparam int unsigned CheckW = (DATA_W <= 1) ? 3 : (DATA_W <= 4) ? 4 :
        (DATA_W <= 11) ? 5 : (DATA_W <= 26) ? 6 : (DATA_W <= 57) ? 7 :
        (DATA_W <= 120) ? 8 : (DATA_W <= 247) ? 9 : (DATA_W <= 502) ? 10 : 11,
    localparam int unsigned CodeW = DATA_W + CheckW
) (
    // T2
    input  logic      [Ways-1:0][ CodeW-1:0] read_row_i,
    output logic      [Ways-1:0][DATA_W-1:0] read_data_o,
    output logic      [Ways-1:0][CheckW-1:0] read_check_o,
    output way_mask_t                        corrected_o,
    output way_mask_t                        uncorrectable_o,

    // T4
    input  logic [WORDS-1:0][DATA_W-1:0] encode_data_i,
    output logic [WORDS-1:0][CheckW-1:0] encode_check_o,

    // T5: check bits of the data as encoded, and how its two low bits have
    // changed since
    input  logic [Ways-1:0][DATA_W-1:0] write_data_i,
    input  logic [Ways-1:0][CheckW-1:0] write_check_i,
    input  logic [Ways-1:0][       1:0] write_delta_i,
    input  logic [Ways-1:0][ CodeW-1:0] write_flip_i,
    output logic [Ways-1:0][ CodeW-1:0] write_row_o
);

  for (genvar w = 0; w < Ways; w++) begin : g_read
    // An uncorrectable word comes out with its data bits as stored
    smn_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code_i         (read_row_i[w]),
        .data_o         (read_data_o[w]),
        .corrected_o    (corrected_o[w]),
        .uncorrectable_o(uncorrectable_o[w])
    );

    assign read_check_o[w] = read_row_i[w][CodeW-1:DATA_W];
  end

  for (genvar k = 0; k < WORDS; k++) begin : g_encode
    // The data half of the code is the input again
    /* verilator lint_off UNUSEDSIGNAL */
    logic [CodeW-1:0] code;
    /* verilator lint_on UNUSEDSIGNAL */

    smn_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i(encode_data_i[k]),
        .code_o(code)
    );

    assign encode_check_o[k] = code[CodeW-1:DATA_W];
  end

  // Check columns of data bits 0 and 1
  logic [CodeW-1:0] bit0_code;
  logic [CodeW-1:0] bit1_code;

  smn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_bit0 (
      .data_i(DATA_W'(1'b1)),
      .code_o(bit0_code)
  );

  smn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_bit1 (
      .data_i(DATA_W'(2'b10)),
      .code_o(bit1_code)
  );

  for (genvar w = 0; w < Ways; w++) begin : g_write
    logic [CheckW-1:0] check;

    assign check = write_check_i[w] ^ (bit0_code[CodeW-1:DATA_W] & {CheckW{write_delta_i[w][0]}})
        ^ (bit1_code[CodeW-1:DATA_W] & {CheckW{write_delta_i[w][1]}});
    assign write_row_o[w] = {check, write_data_i[w]} ^ write_flip_i[w];
  end

`ifndef SYNTHESIS
  // The column constants carry their data bit and nothing else
  always_comb begin
    assert (bit0_code[DATA_W-1:0] == DATA_W'(1'b1) && bit1_code[DATA_W-1:0] == DATA_W'(2'b10))
    else $error("check columns of the low data bits");
  end
`endif

endmodule
