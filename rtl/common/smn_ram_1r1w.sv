// One-read one-write RAM, read data one cycle after re_i

`include "smn_assert.svh"

module smn_ram_1r1w #(
    parameter  int unsigned WIDTH = 32,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned AddrW = (DEPTH > 1) ? unsigned'($clog2(DEPTH)) : 1
) (
    input  logic             clk_i,
    input  logic             we_i,
    input  logic [AddrW-1:0] waddr_i,
    input  logic [WIDTH-1:0] wdata_i,
    input  logic             re_i,
    input  logic [AddrW-1:0] raddr_i,
    output logic [WIDTH-1:0] rdata_o
);

  // Arrays up to this size stay in flops
  localparam int unsigned FlopLimit = 4096;

  // Candidate macros, footprints counted as in smn_ram_sp
  localparam int unsigned Macro128x64 = 0;
  localparam int unsigned Macro64x64 = 1;
  localparam int unsigned Macro32x46 = 2;
  localparam int unsigned MacroCount = Macro32x46 + 1;

  // Highest index first, the top slot unused
  localparam smn_pkg::ram_macro_table_t Macros = {
    smn_pkg::ram_macro(1, 1, 0),
    smn_pkg::ram_macro(32, 46, 1008 * 2080 / 100 + 20000),
    smn_pkg::ram_macro(64, 64, 1236 * 3200 / 100 + 20000),
    smn_pkg::ram_macro(128, 64, 1236 * 3760 / 100 + 20000)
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
      if (we_i) begin
        memory[waddr_i] <= wdata_i;
      end
    end

    // A read of the row being written on the same edge returns the old row
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= memory[raddr_i];
      end
    end

  end else begin : g_macros

    logic [Rows-1:0][Columns*Bits-1:0] row_rdata;
    logic [Columns*Bits-1:0] wdata_padded;
    logic [MacroAddrW-1:0] macro_waddr;
    logic [MacroAddrW-1:0] macro_raddr;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;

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
      assign macro_waddr = {{(MacroAddrW - AddrW) {1'b0}}, waddr_i};
      assign macro_raddr = {{(MacroAddrW - AddrW) {1'b0}}, raddr_i};
    end else begin : g_addr_cut
      assign macro_waddr = waddr_i[MacroAddrW-1:0];
      assign macro_raddr = raddr_i[MacroAddrW-1:0];
    end

    if (Rows > 1) begin : g_row
      assign write_row = RowW'(waddr_i >> MacroAddrW);
      assign read_row  = RowW'(raddr_i >> MacroAddrW);
    end else begin : g_one_row
      assign write_row = '0;
      assign read_row  = '0;
    end

    // Tiles
    for (genvar r = 0; r < Rows; r++) begin : g_rows
      logic write_enable;
      logic read_enable;
      assign write_enable = we_i && (write_row == RowW'(unsigned'(r)));
      assign read_enable  = re_i && (read_row == RowW'(unsigned'(r)));

      for (genvar c = 0; c < Columns; c++) begin : g_columns
        if (Macro == Macro128x64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[c*Bits+:Bits]),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*Bits+:Bits])
          );
        end else if (Macro == Macro64x64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[c*Bits+:Bits]),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*Bits+:Bits])
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_padded[c*Bits+:Bits]),
              .wmask_in ('1),
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*Bits+:Bits])
          );
        end
      end
    end

    // Output row select, held between reads like the macros' outputs. It is
    // kept one-hot so that no decode sits between the flops and the mux.
    if (Rows > 1) begin : g_select
      logic [Rows-1:0] read_select_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_select_q <= Rows'(1) << read_row;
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

  `SMN_ASSERT(WriteKnown, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `SMN_ASSERT(ReadKnown, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)
  `SMN_ASSERT(WriteInRange, we_i |-> 32'(waddr_i) < DEPTH, clk_i, 1'b1)
  `SMN_ASSERT(ReadInRange, re_i |-> 32'(raddr_i) < DEPTH, clk_i, 1'b1)

endmodule
