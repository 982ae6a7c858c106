// Single-port RAM, read data one cycle after a read request

`include "smn_assert.svh"

module smn_ram_sp #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 256,
    localparam int unsigned AddrW = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic             clk_i,
    input  logic             req_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  // Arrays up to this size stay in flops
  localparam int unsigned FlopLimit = 4096;

  // Candidate macros
  localparam int unsigned MacroFlops = 0;
  localparam int unsigned Macro256x256 = 1;
  localparam int unsigned Macro64x256 = 2;
  localparam int unsigned Macro2048x39 = 3;
  localparam int unsigned Macro128x64 = 4;
  localparam int unsigned MacroCount = 5;

  function automatic int unsigned macro_words(int unsigned macro);
    case (macro)
      Macro256x256: return 256;
      Macro64x256: return 64;
      Macro2048x39: return 2048;
      Macro128x64: return 128;
      default: return DEPTH;
    endcase
  endfunction

  function automatic int unsigned macro_bits(int unsigned macro);
    case (macro)
      Macro256x256: return 256;
      Macro64x256: return 256;
      Macro2048x39: return 39;
      Macro128x64: return 64;
      default: return WIDTH;
    endcase
  endfunction

  // Footprint in units of 0.01 um2: the macro with its 2 um placement halo,
  // plus a flat 200 um2 for pin escape and power straps so that a few large
  // macros win over many small ones of the same bit area
  function automatic int unsigned macro_area(int unsigned macro);
    case (macro)
      Macro256x256: return 3725 * 8800 / 100 + 20000;
      Macro64x256: return 3725 * 5080 / 100 + 20000;
      Macro2048x39: return 2433 * 17060 / 100 + 20000;
      Macro128x64: return 2072 * 2560 / 100 + 20000;
      default: return 0;
    endcase
  endfunction

  function automatic int unsigned pick_macro();
    int unsigned best_area;
    int unsigned area;
    int unsigned tiles;
    int unsigned best;
    best = Macro256x256;
    best_area = '1;
    for (int unsigned macro = 1; macro < MacroCount; macro++) begin
      tiles = ((DEPTH + macro_words(macro) - 1) / macro_words(macro)) *
          ((WIDTH + macro_bits(macro) - 1) / macro_bits(macro));
      area = tiles * macro_area(macro);
      if (area < best_area) begin
        best_area = area;
        best = macro;
      end
    end
    return best;
  endfunction

`ifdef SMN_RAM_FLAT
  localparam int unsigned Macro = MacroFlops;
`else
  localparam int unsigned Macro = (WIDTH * DEPTH > FlopLimit) ? pick_macro() : MacroFlops;
`endif

  localparam int unsigned Words = macro_words(Macro);
  localparam int unsigned Bits = macro_bits(Macro);
  localparam int unsigned Rows = (DEPTH + Words - 1) / Words;
  localparam int unsigned Columns = (WIDTH + Bits - 1) / Bits;
  localparam int unsigned MacroAddrW = (Words > 1) ? unsigned'($clog2(Words)) : 1;
  localparam int unsigned RowW = (Rows > 1) ? unsigned'($clog2(Rows)) : 1;

  if (Macro == MacroFlops) begin : g_flops

    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          memory[addr_i] <= wdata_i;
        end else begin
          rdata_o <= memory[addr_i];
        end
      end
    end

  end else begin : g_macros

    logic [Rows-1:0][Columns*Bits-1:0] row_rdata;
    logic [Columns*Bits-1:0] wdata_padded;
    logic [MacroAddrW-1:0] macro_addr;
    logic [RowW-1:0] row;

    // The last column's spare bits are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [Columns*Bits-1:0] rdata_padded;
    /* verilator lint_on UNUSEDSIGNAL */

    if (Columns * Bits > WIDTH) begin : g_pad
      assign wdata_padded = {{(Columns * Bits - WIDTH) {1'b0}}, wdata_i};
    end else begin : g_no_pad
      assign wdata_padded = wdata_i;
    end
    if (MacroAddrW > AddrW) begin : g_addr_extend
      assign macro_addr = {{(MacroAddrW - AddrW) {1'b0}}, addr_i};
    end else begin : g_addr_cut
      assign macro_addr = addr_i[MacroAddrW-1:0];
    end

    if (Rows > 1) begin : g_row
      assign row = RowW'(addr_i >> MacroAddrW);
    end else begin : g_one_row
      assign row = '0;
    end

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic enable;
      assign enable = req_i && (row == RowW'(unsigned'(r)));

      for (genvar c = 0; c < Columns; c++) begin : g_columns
        if (Macro == Macro256x256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end else if (Macro == Macro64x256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end else if (Macro == Macro2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (wdata_padded[c*Bits+:Bits]),
              .rd_out (row_rdata[r][c*Bits+:Bits])
          );
        end
      end
    end

    // Output row select, held between reads like the macros' outputs
    if (Rows > 1) begin : g_select
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_row_q <= row;
        end
      end

      assign rdata_padded = row_rdata[read_row_q];
    end else begin : g_no_select
      assign rdata_padded = row_rdata[0];
    end

    assign rdata_o = rdata_padded[WIDTH-1:0];

  end

  `SMN_ASSERT(AddrKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `SMN_ASSERT(AddrInRange, req_i |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)

endmodule
