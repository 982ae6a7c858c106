// Proof harness of smn_tracker_offer: free candidates and withdrawals, a router that grants
// only a destination that was pending in the cycle before and never one twice in a row

// The checker holds the rules of the sources.
module smn_tracker_offer_formal
  import smn_pkg::*;
#(
    parameter int unsigned ENTRIES = 8,
    parameter int unsigned DESTS = 3,
    parameter int unsigned GROUP = 4,
    parameter int unsigned WAIT_BOUND = ENTRIES,
    localparam int unsigned IndexW = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic   [  DESTS-1:0][ENTRIES-1:0] candidate_i,
    input logic   [ENTRIES-1:0]              withdraw_i,
    input logic   [ENTRIES-1:0][        1:0] payload_i,
    input grant_t                            grant_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  logic [DESTS-1:0] pending;
  logic [DESTS-1:0] pending_q;
  grant_t grant_q;
  logic granted_valid;
  logic [ENTRIES-1:0] granted;
  logic [IndexW-1:0] granted_index;
  logic [1:0] granted_payload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      grant_q   <= '0;
    end else begin
      pending_q <= pending;
      grant_q   <= grant_i;
    end
  end

  // Reset first, then the router's rules
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      if (grant_i.valid) begin
        assume (32'(grant_i.agent) < DESTS);
        assume (pending_q[grant_i.agent]);
        assume (!(grant_q.valid && grant_q.agent == grant_i.agent));
      end
    end
  end

  smn_tracker_offer #(
      .ENTRIES(ENTRIES),
      .DESTS  (DESTS),
      .GROUP  (GROUP),
      .T      (logic [1:0])
  ) u_offer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .candidate_i      (candidate_i),
      .withdraw_i       (withdraw_i),
      .payload_i        (payload_i),
      .pending_o        (pending),
      .grant_i          (grant_i),
      .granted_valid_o  (granted_valid),
      .granted_o        (granted),
      .granted_index_o  (granted_index),
      .granted_payload_o(granted_payload)
  );

  smn_tracker_offer_check #(
      .ENTRIES   (ENTRIES),
      .DESTS     (DESTS),
      .WAIT_BOUND(WAIT_BOUND)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .candidate_i    (candidate_i),
      .withdraw_i     (withdraw_i),
      .grant_i        (grant_i),
      .granted_valid_o(granted_valid),
      .granted_o      (granted),
      .granted_index_o(granted_index)
  );

  // The payload goes unchecked here
  logic unused_payload;
  assign unused_payload = ^granted_payload;

endmodule
