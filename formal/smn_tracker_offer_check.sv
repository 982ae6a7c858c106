// Offer checker for smn_tracker_offer, used by the proof and bound into simulation

// The checks look at the ports only. An entry counts as sent to a destination from its grant
// until the source drops its candidate bit, and as withdrawn from its withdrawal until then.
// While an entry waits for a destination we count the grants that go to other entries of that
// destination, and the count must stay within WAIT_BOUND.
module smn_tracker_offer_check
  import smn_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned DESTS = 3,
    parameter int unsigned WAIT_BOUND = ENTRIES,
    localparam int unsigned IndexW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1,
    localparam int unsigned WaitW = $clog2(WAIT_BOUND + 2)
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic   [  DESTS-1:0][ENTRIES-1:0] candidate_i,
    input logic   [ENTRIES-1:0]              withdraw_i,
    input grant_t                            grant_i,
    input logic                              granted_valid_o,
    input logic   [ENTRIES-1:0]              granted_o,
    input logic   [ IndexW-1:0]              granted_index_o
);

  // Grants at the ports
  logic [  DESTS-1:0][ENTRIES-1:0] grant_at;
  logic [  DESTS-1:0]              grant_dest;
  logic                            withdrew_q;
  logic [ENTRIES-1:0]              withdraw_q;

  for (genvar d = 0; d < DESTS; d++) begin : g_grant
    assign grant_dest[d] = grant_i.valid && (grant_i.agent == agent_id_t'(unsigned'(d)));
    assign grant_at[d]   = grant_dest[d] ? granted_o : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      withdrew_q <= 1'b0;
      withdraw_q <= '0;
    end else begin
      withdrew_q <= |withdraw_i;
      withdraw_q <= withdraw_i;
    end
  end

  // Shape of the grant
  GrantOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (granted_o & (granted_o - 1'b1)) == '0);
  GrantValid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) granted_valid_o == |granted_o);
  GrantIndex :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !granted_valid_o
                   || granted_o[granted_index_o]);
  GrantOnlyGranted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i.valid || !granted_valid_o);

  // A grant of a pending destination finds its offer unless an entry withdrew just before
  GrantOffered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_i.valid || granted_valid_o
                   || withdrew_q);

  logic [DESTS-1:0][ENTRIES-1:0]            sent_q;
  logic [DESTS-1:0][ENTRIES-1:0]            sent_old_q;
  logic [DESTS-1:0][ENTRIES-1:0]            gone_q;
  logic [DESTS-1:0][ENTRIES-1:0]            live_q;
  logic [DESTS-1:0][ENTRIES-1:0]            asked_q;
  logic [DESTS-1:0][ENTRIES-1:0]            taken_q;
  logic [DESTS-1:0][ENTRIES-1:0][WaitW-1:0] waited_q;

  for (genvar d = 0; d < DESTS; d++) begin : g_dest
    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
      logic waiting;
      logic other;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sent_q[d][e] <= 1'b0;
          sent_old_q[d][e] <= 1'b0;
          gone_q[d][e] <= 1'b0;
          live_q[d][e] <= 1'b0;
          asked_q[d][e] <= 1'b0;
          taken_q[d][e] <= 1'b0;
        end else begin
          asked_q[d][e] <= candidate_i[d][e];
          taken_q[d][e] <= grant_at[d][e];
          sent_q[d][e] <= grant_at[d][e] || (sent_q[d][e] && candidate_i[d][e]);
          sent_old_q[d][e] <= sent_q[d][e];
          gone_q[d][e] <= withdraw_i[e] || (gone_q[d][e] && candidate_i[d][e]);
          live_q[d][e] <= candidate_i[d][e] && !withdraw_i[e];
        end
      end

      // Environment: a candidate bit stays until its entry is granted or withdrawn, and then
      // drops within one cycle of a withdrawal and two of a grant. The proof assumes these and
      // the simulations assert them.
      logic held;
      logic dropped;

      assign held = !asked_q[d][e] || withdraw_q[e] || taken_q[d][e] || sent_q[d][e]
          || candidate_i[d][e];
      assign dropped = !candidate_i[d][e] || !(withdraw_q[e] || (sent_q[d][e] && sent_old_q[d][e]));

`ifdef FORMAL
      CandidateHeld :
      assume property (@(posedge clk_i) disable iff (!rst_ni) held);
      CandidateDropped :
      assume property (@(posedge clk_i) disable iff (!rst_ni) dropped);
`else
      CandidateHeld :
      assert property (@(posedge clk_i) disable iff (!rst_ni) held);
      CandidateDropped :
      assert property (@(posedge clk_i) disable iff (!rst_ni) dropped);
`endif

      // Sent once per request, never after a withdrawal, and only while asked for
      NoDoubleSend :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_at[d][e] && sent_q[d][e]));
      NoSendWithdrawn :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_at[d][e] && gone_q[d][e]));
      SendAsked :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !grant_at[d][e] || live_q[d][e]);

      // Grants to the other entries of this destination while this one waits
      assign waiting = candidate_i[d][e] && !withdraw_i[e] && !sent_q[d][e] && !gone_q[d][e];
      assign other   = grant_dest[d] && granted_valid_o && !granted_o[e];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waited_q[d][e] <= '0;
        end else if (!waiting || grant_at[d][e]) begin
          waited_q[d][e] <= '0;
        end else if (other && 32'(waited_q[d][e]) <= WAIT_BOUND) begin
          waited_q[d][e] <= waited_q[d][e] + 1'b1;
        end
      end

      WaitBounded :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(waited_q[d][e]) <= WAIT_BOUND);
    end
  end

`ifdef FORMAL
  // The proof must reach an entry that waits the whole bound
  LongestWait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(waited_q[0][0]) == WAIT_BOUND);
`endif

endmodule

`ifndef FORMAL
bind smn_tracker_offer smn_tracker_offer_check #(
    .ENTRIES   (ENTRIES),
    .DESTS     (DESTS),
    .WAIT_BOUND((ENTRIES + GROUP - 1) / GROUP * GROUP)
) u_offer_check (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .candidate_i    (candidate_i),
    .withdraw_i     (withdraw_i),
    .grant_i        (grant_i),
    .granted_valid_o(granted_valid_o),
    .granted_o      (granted_o),
    .granted_index_o(granted_index_o)
);
`endif
