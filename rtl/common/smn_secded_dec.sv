// Hsiao SECDED decoder: corrects one flipped bit, flags two

`include "smn_assert.svh"

module smn_secded_dec #(
    parameter int unsigned DATA_W = 64,
    localparam int unsigned CheckW = (DATA_W <= 1) ? 3 : (DATA_W <= 4) ? 4 :
      (DATA_W <= 11) ? 5 : (DATA_W <= 26) ? 6 : (DATA_W <= 57) ? 7 :
      (DATA_W <= 120) ? 8 : (DATA_W <= 247) ? 9 : (DATA_W <= 502) ? 10 : 11,
    localparam int unsigned CodeW = DATA_W + CheckW
) (
    input  logic [ CodeW-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    output logic              corrected_o,
    output logic              uncorrectable_o
);

  // Same columns as smn_secded_enc
  function automatic logic [DATA_W-1:0][CheckW-1:0] all_columns();
    logic [DATA_W-1:0][CheckW-1:0] columns;
    int unsigned found;
    columns = '0;
    found   = 0;
    for (int unsigned weight = 3; weight <= CheckW; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CheckW); value++) begin
        if (unsigned'($countones(value)) == weight && found < DATA_W) begin
          columns[found] = CheckW'(value);
          found++;
        end
      end
    end
    return columns;
  endfunction

  localparam logic [DATA_W-1:0][CheckW-1:0] Columns = all_columns();

  logic [CheckW-1:0] syndrome;
  logic [DATA_W-1:0] flip;
  logic              check_bit_error;

  always_comb begin
    syndrome = code_i[CodeW-1:DATA_W];
    for (int unsigned i = 0; i < DATA_W; i++) begin
      syndrome ^= Columns[i] & {CheckW{code_i[i]}};
    end
  end

  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    assign flip[i] = (syndrome == Columns[i]);
  end

  assign check_bit_error = $onehot(syndrome);
  assign data_o = code_i[DATA_W-1:0] ^ flip;
  assign corrected_o = (|flip) || check_bit_error;
  assign uncorrectable_o = (|syndrome) && !corrected_o;

  // A clean word is passed through untouched
`ifndef SYNTHESIS
  always_comb begin
    if (!$isunknown(code_i)) begin
      assert ($onehot0(flip))
      else $error("more than one data bit corrected");
      assert (!(corrected_o && uncorrectable_o))
      else $error("corrected and uncorrectable at once");
    end
  end
`endif

endmodule
