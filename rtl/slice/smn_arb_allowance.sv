// Request allowance of every agent toward the router
//
// An agent's requests here are those accepted and not yet retired: busy in a
// tracker, just picked, or buffered. We tell the router each cycle how many
// more it may send, which is the agent's tracker limit less those requests,
// and never more than its room under the response-line cap less the requests
// that the data array does not count yet.

`include "smn_assert.svh"

module smn_arb_allowance
  import smn_pkg::*;
  import smn_slice_pkg::*;
  import smn_arb_pkg::*;
#(
    parameter  int unsigned TRACKERS    = 48,
    parameter  int unsigned AGENT_LINES = 8,
    parameter  int unsigned ENTRIES     = 8,
    localparam int unsigned RoomW       = $clog2(AGENT_LINES + 1),
    localparam int unsigned HeldNeed    = unsigned'($clog2(TRACKERS + ENTRIES + 1)),
    localparam int unsigned HeldW       = (HeldNeed > TrackerIdW) ? HeldNeed : TrackerIdW,
    localparam int unsigned UnseenW     = $clog2(ENTRIES + 4)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [TrackerIdW-1:0] tracker_limit_i,
    input logic [NumAgents-1:0][RoomW-1:0] rdat_room_i,

    // Requests accepted from the edge register, and picked
    input logic       accept_i,
    input slice_req_t req_i,
    input logic       take_new_i,
    input slice_req_t picked_i,

    // Tracker allocation and retirement; only the owner of an allocation is read
    input logic                          alloc_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input tracker_alloc_t                alloc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [TRACKERS-1:0] alloc_mask_i,
    input logic           [TRACKERS-1:0] retire_tracker_i,
    input agent_id_t                     retire_agent_i,

    output logic [NumAgents-1:0][AllowanceW-1:0] req_allowance_o,

    // Counts, for the arbiter's own checks
    output logic                                    retire_counted_o,
    output agent_id_t                               retire_owner_o,
    output logic       [NumAgents-1:0][  HeldW-1:0] held_o,
    output logic       [NumAgents-1:0][UnseenW-1:0] unseen_o,
    output agent_vec_t [          1:0]              recent_picks_o
);

  localparam int unsigned AllowanceMax = (1 << AllowanceW) - 1;

  typedef logic [TRACKERS-1:0] tracker_vec_t;
  typedef logic [HeldW-1:0] held_t;
  typedef logic [UnseenW-1:0] unseen_t;
  typedef logic [AllowanceW-1:0] allowance_t;

  // Owner of every tracker, written from the allocation register a cycle
  // after the pick, which is long before the tracker can retire. Maintenance
  // trackers count for no agent.
  tracker_vec_t counted_q;
  agent_id_t [TRACKERS-1:0] owner_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= '0;
    end else begin
      counted_q <= counted_q & ~retire_tracker_i;
      if (alloc_valid_i) begin
        counted_q <= (counted_q & ~retire_tracker_i & ~alloc_mask_i) |
            (alloc_i.maint ? '0 : alloc_mask_i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (alloc_valid_i && !alloc_i.maint && alloc_mask_i[t]) begin
        owner_q[t] <= alloc_i.request.agent;
      end
    end
  end

  // Accepts and retirements
  logic       retire_counted;
  agent_id_t  retire_owner;
  agent_vec_t accept_onehot;
  agent_vec_t retire_onehot;

  assign retire_counted = |(counted_q & retire_tracker_i);

  smn_onehot_mux #(
      .N(TRACKERS),
      .T(agent_id_t)
  ) u_retire_owner (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (owner_q),
      .select_i(retire_tracker_i),
      .out_o   (retire_owner)
  );
  assign accept_onehot = accept_i ? agent_onehot(req_i.agent) : '0;
  assign retire_onehot = retire_counted ? agent_onehot(retire_owner) : '0;

  // Requests that the data array's line room does not count yet: accepted,
  // and picked less than two cycles ago, since the array counts a request
  // from the cycle after its allocation
  agent_vec_t                 accept_lines;
  agent_vec_t                 pick_lines;
  agent_vec_t                 pick_lines_q;
  agent_vec_t                 pick_lines_qq;
  unseen_t    [NumAgents-1:0] unseen_q;
  unseen_t    [NumAgents-1:0] unseen_d;

  assign accept_lines = accept_i ? line_agents(req_i) : '0;
  assign pick_lines   = take_new_i ? line_agents(picked_i) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_lines_q  <= '0;
      pick_lines_qq <= '0;
    end else begin
      pick_lines_q  <= pick_lines;
      pick_lines_qq <= pick_lines_q;
    end
  end

  held_t      [NumAgents-1:0] held_q;
  held_t      [NumAgents-1:0] held_d;
  allowance_t [NumAgents-1:0] allowance_q;
  allowance_t [NumAgents-1:0] allowance_d;

  // Room under the tracker limit, and under the response-line cap as if
  // every request in flight would return data. Requests are accepted from
  // the edge register, so the allowance in cycle t counts every request the
  // port took before t - 1, and the router counts the rest itself. It is
  // capped at AllowanceMax, which limits one agent's requests in flight
  // from the router toward this slice but leaves a lone stream its full
  // rate.
  always_comb begin
    for (int unsigned a = 0; a < NumAgents; a++) begin
      logic [HeldW:0] limit_room;
      logic [HeldW:0] line_room;
      logic [HeldW:0] room;
      held_d[a] = held_q[a] + held_t'(accept_onehot[a]) - held_t'(retire_onehot[a]);
      unseen_d[a] = unseen_q[a] + unseen_t'(accept_lines[a]) - unseen_t'(pick_lines_qq[a]);
      limit_room = {1'b0, HeldW'(tracker_limit_i)} - {1'b0, held_d[a]};
      line_room = (HeldW + 1)'(rdat_room_i[a]) - (HeldW + 1)'(unseen_d[a]);
      room = (line_room < limit_room) ? line_room : limit_room;
      if (limit_room[HeldW] || line_room[HeldW]) begin
        allowance_d[a] = '0;
      end else if (room > (HeldW + 1)'(AllowanceMax)) begin
        allowance_d[a] = allowance_t'(AllowanceMax);
      end else begin
        allowance_d[a] = allowance_t'(room);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      unseen_q <= '0;
      allowance_q <= '0;
    end else begin
      held_q <= held_d;
      unseen_q <= unseen_d;
      allowance_q <= allowance_d;
    end
  end

  assign req_allowance_o = allowance_q;
  assign retire_counted_o = retire_counted;
  assign retire_owner_o = retire_owner;
  assign held_o = held_q;
  assign unseen_o = unseen_q;
  assign recent_picks_o = {pick_lines_qq, pick_lines_q};

  // Assertions
  `SMN_ASSERT_KNOWN(RoomKnown, rdat_room_i)
  `SMN_ASSERT(RetireOfOwner, retire_counted |-> retire_agent_i == retire_owner)
  `SMN_ASSERT_KNOWN(AllowanceKnown, req_allowance_o)

endmodule
