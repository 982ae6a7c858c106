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

  // Candidate macros. Footprints hold the 2 um placement halo plus a flat
  // 200 um2 for pin escape and power straps, so that a few large macros win
  // over many small ones of the same bit area.
  localparam int unsigned Macro256x256 = 0;
  localparam int unsigned Macro64x256 = 1;
  localparam int unsigned Macro2048x39 = 2;
  localparam int unsigned Macro128x64 = 3;
  localparam int unsigned MacroCount = Macro128x64 + 1;

  // Highest index first
  localparam smn_pkg::ram_macro_table_t Macros = {
    smn_pkg::ram_macro(128, 64, 2072 * 2560 / 100 + 20000),
    smn_pkg::ram_macro(2048, 39, 2433 * 17060 / 100 + 20000),
    smn_pkg::ram_macro(64, 256, 3725 * 5080 / 100 + 20000),
    smn_pkg::ram_macro(256, 256, 3725 * 8800 / 100 + 20000)
  };

`ifdef SMN_RAM_FLAT
  localparam bit InFlops = 1'b1;
`else
  localparam bit InFlops = WIDTH * DEPTH <= FlopLimit;
`endif

  localparam int unsigned Macro = smn_pkg::ram_macro_pick(Macros, MacroCount, WIDTH, DEPTH);
  localparam int unsigned Words = InFlops ? DEPTH : Macros[Macro].words;
  localparam int unsigned Bits = InFlops ? WIDTH : Macros[Macro].bits;
  localparam int unsigned Rows = (DEPTH + Words - 1) / Words;
  localparam int unsigned Columns = (WIDTH + Bits - 1) / Bits;
  localparam int unsigned MacroAddrW = (Words > 1) ? unsigned'($clog2(Words)) : 1;
  localparam int unsigned RowW = (Rows > 1) ? unsigned'($clog2(Rows)) : 1;

  if (InFlops) begin : g_flops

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

    // Output row select, held between reads like the macros' outputs. It is
    // kept one-hot so that no decode sits between the flops and the mux.
    if (Rows > 1) begin : g_select
      logic [Rows-1:0] read_select_q;

      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_select_q <= Rows'(1) << row;
        end
      end

      always_comb begin
        rdata_padded = '0;
        for (int unsigned r = 0; r < Rows; r++) begin
          rdata_padded |= row_rdata[r] & {(Columns * Bits) {read_select_q[r]}};
        end
      end
    end else begin : g_no_select
      assign rdata_padded = row_rdata[0];
    end

    assign rdata_o = rdata_padded[WIDTH-1:0];

  end

  `SMN_ASSERT(AddrKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)
  `SMN_ASSERT(AddrInRange, req_i |-> 32'(addr_i) < DEPTH, clk_i, 1'b1)

endmodule
