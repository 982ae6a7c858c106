// Hsiao SECDED encoder for any data width; code_o is {check, data}

`include "smn_assert.svh"

module smn_secded_enc #(
    parameter int unsigned DATA_W = 64,
    // Fewest check bits whose odd-weight columns of weight 3 or more cover DATA_W
    localparam int unsigned CheckW = (DATA_W <= 1) ? 3 : (DATA_W <= 4) ? 4 :
      (DATA_W <= 11) ? 5 : (DATA_W <= 26) ? 6 : (DATA_W <= 57) ? 7 :
      (DATA_W <= 120) ? 8 : (DATA_W <= 247) ? 9 : (DATA_W <= 502) ? 10 : 11,
    localparam int unsigned CodeW = DATA_W + CheckW
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [ CodeW-1:0] code_o
);

  // Column of data bit i: the i-th odd-weight word of CheckW bits, taking
  // weight 3 first, then 5 and up, each in increasing value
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

  logic [CheckW-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      check ^= Columns[i] & {CheckW{data_i[i]}};
    end
  end

  assign code_o = {check, data_i};

  // Every column distinct and of odd weight at least 3
  `SMN_ASSERT_INIT(ColumnsValid, columns_valid())

  function automatic bit columns_valid();
    for (int unsigned i = 0; i < DATA_W; i++) begin
      if ($countones(Columns[i]) < 3 || $countones(Columns[i]) % 2 == 0) return 1'b0;
      for (int unsigned j = 0; j < i; j++) begin
        if (Columns[i] == Columns[j]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

endmodule
