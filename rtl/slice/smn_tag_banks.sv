// Tag and directory rows of one slice in four single-port banks
//
// The bank is chosen by set[1:0]. A pass reads its row in T1 and the pass in
// T5 writes its row back, and the arbiter keeps the two off the same bank.
// After reset we write every row to zero, which decodes as invalid ways,
// before the first pass is let in.

`include "smn_assert.svh"

module smn_tag_banks
  import smn_slice_pkg::*;
#(
    parameter int unsigned ROW_W = 64,
    parameter int unsigned BANK_ROWS = 512,
    localparam int unsigned RowAddrW = unsigned'($clog2(BANK_ROWS))
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic init_done_o,
    output logic init_done_next_o,

    input logic read_i,
    input set_t read_set_i,

    input logic             write_i,
    input set_t             write_set_i,
    input logic [ROW_W-1:0] write_row_i,

    output logic [TagBanks-1:0][ROW_W-1:0] bank_rdata_o
);

  typedef logic [RowAddrW-1:0] row_addr_t;
  typedef logic [1:0] bank_t;

  // Each helper reads a part of the set
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bank_t bank_of(set_t set);
    return set[1:0];
  endfunction

  function automatic row_addr_t row_of(set_t set);
    return set[RowAddrW+1:2];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Reset walk
  logic      init_done_q;
  row_addr_t init_row_q;

  // The flag that leaves the banks is a kept copy, so that the slice's units
  // do not load the banks' own flag. The ports of the slice take the next
  // value into flops of their own.
  (* keep = "true" *)logic      init_done_copy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_done_copy_q <= 1'b0;
      init_row_q <= '0;
    end else if (!init_done_q) begin
      init_row_q <= init_row_q + 1'b1;
      if (init_row_q == row_addr_t'(BANK_ROWS - 1)) begin
        init_done_q <= 1'b1;
        init_done_copy_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_copy_q;
  assign init_done_next_o = init_done_q || init_row_q == row_addr_t'(BANK_ROWS - 1);

  // Banks
  for (genvar b = 0; b < TagBanks; b++) begin : g_bank
    logic                  read;
    logic                  write;
    logic                  request;
    logic                  write_enable;
    row_addr_t             address;
    logic      [ROW_W-1:0] wdata;

    assign read  = read_i && bank_of(read_set_i) == bank_t'(b);
    assign write = write_i && bank_of(write_set_i) == bank_t'(b);

    // An all-zero codeword is a valid invalid entry
    always_comb begin
      if (!init_done_q) begin
        request = 1'b1;
        write_enable = 1'b1;
        address = init_row_q;
        wdata = '0;
      end else begin
        request = read || write;
        write_enable = write;
        address = write ? row_of(write_set_i) : row_of(read_set_i);
        wdata = write_row_i;
      end
    end

    smn_ram_sp #(
        .WIDTH(ROW_W),
        .DEPTH(BANK_ROWS)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (request),
        .we_i   (write_enable),
        .addr_i (address),
        .wdata_i(wdata),
        .rdata_o(bank_rdata_o[b])
    );

    `SMN_ASSERT(ReadMeetsWrite, !(read && write))
  end

  `SMN_ASSERT(NoPassBeforeInit, read_i |-> init_done_q)
  `SMN_ASSERT(InitDoneHolds, init_done_q |=> init_done_q)
  `SMN_ASSERT(InitDoneCopy, init_done_copy_q == init_done_q)
  `SMN_ASSERT(InitDoneNextRises, init_done_next_o |=> init_done_q)
  `SMN_ASSERT(InitDoneNextLow, !init_done_next_o |=> !init_done_q)

endmodule
