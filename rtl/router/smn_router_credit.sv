// Credit return for one inbound channel of one agent port

`include "smn_assert.svh"

module smn_router_credit #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned MAX_FREE = 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1),
    localparam int unsigned FreeW = $clog2(MAX_FREE + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              enable_i,
    input  logic              transfer_i,
    input  logic [ FreeW-1:0] free_count_i,
    input  logic [CountW-1:0] occupancy_i,
    output logic              credit_o
);

  logic [CountW-1:0] owed_q, owed_d;
  logic credit_q, credit_d;

  // One credit a cycle while any is owed, none before every slice is ready
  assign credit_d = enable_i && (owed_q != '0);

  // The freed count comes late from the slice grants, so every sum is
  // formed ahead of it and the count only selects one
  logic [(1<<FreeW)-1:0][CountW-1:0] owed_after;

  for (genvar free = 0; free < (1 << FreeW); free++) begin : g_owed_after
    assign owed_after[free] = owed_q - CountW'(credit_d) + CountW'(free);
  end

  assign owed_d = owed_after[free_count_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q   <= CountW'(DEPTH);
      credit_q <= 1'b0;
    end else begin
      owed_q   <= owed_d;
      credit_q <= credit_d;
    end
  end

  assign credit_o = credit_q;

`ifndef SYNTHESIS
  // Credits the agent holds, rebuilt from the pulses it has seen
  logic [CountW-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + CountW'(credit_q) - CountW'(transfer_i);
    end
  end

  `SMN_ASSERT(TransferWithoutCredit, transfer_i |-> held_q != '0)
  `SMN_ASSERT(
      CreditsConserved,
      ({1'b0, held_q} + (CountW + 1)'(credit_q) + {1'b0, owed_q} + {1'b0, occupancy_i}) == (CountW + 1)'(DEPTH))
  `SMN_ASSERT(OwedBounded, owed_q <= CountW'(DEPTH))
  `SMN_ASSERT(NoCreditBeforeInit, !enable_i |=> !credit_o)
`endif

endmodule
