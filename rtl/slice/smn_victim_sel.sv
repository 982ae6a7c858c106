// Victim selection for one slice
//
// In T3 we sort the allowed ways of the set into the tiers of the current
// mode and find the winning tier, the first with a member, locked or not. In
// T4 that tier picks its way: DRRIP by RRPV, the invalid tier by lowest way,
// the random tier from the LFSR. When every member is locked we return the
// way the order would pick without locks, and the miss parks behind it.
// PSEL, the BRRIP counter and the LFSR change only when the pass in T5
// commits, and T4 sees their values after that commit.

`include "smn_assert.svh"

module smn_victim_sel
  import smn_pkg::*;
  import smn_slice_pkg::*;
  import smn_reg_pkg::*;
#(
    parameter int unsigned SETS = 2048
) (
    input logic       clk_i,
    input logic       rst_ni,
    // The slice configuration also carries other units' fields
    /* verilator lint_off UNUSEDSIGNAL */
    input slice_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // T3: the set as read
    input logic                 pass_i,
    input way_mask_t            valid_i,
    input way_mask_t            free_i,
    input rrpv_t     [Ways-1:0] rrpv_i,
    input core_vec_t [Ways-1:0] core_valid_i,
    input class_id_t [Ways-1:0] way_cls_i,
    input way_mask_t            locked_i,
    input agent_id_t            agent_i,
    input class_id_t            cls_i,
    // A WriteStash keeps to its class's way mask whatever MASKS is. The
    // default serves benches that drive no opcode.
    input logic                 stash_i = 1'b0,
    // Sets above SETS are never addressed
    /* verilator lint_off UNUSEDSIGNAL */
    input set_t                 set_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // T4: the choice
    output logic                 found_o,
    output logic                 park_o,
    output way_t                 way_o,
    output way_mask_t            way_onehot_o,
    output rrpv_t     [Ways-1:0] rrpv_o,

    // T5: the pass takes its way
    input  logic          commit_i,
    output victim_event_t event_o
);

  localparam int unsigned SetBits = unsigned'($clog2(SETS));
  localparam int unsigned GroupBits = SetBits - 6;
  localparam rrpv_t RrpvMax = rrpv_t'(3);
  localparam logic [PselW-1:0] PselReset = PselW'(512);
  localparam logic [PselW-1:0] PselMax = '1;

  // Tier numbers, in the order they are tried
  localparam int unsigned Tiers = 4;
  localparam int unsigned TierFree = 0;
  localparam int unsigned TierDrrip = 1;
  localparam int unsigned TierRequester = 2;
  localparam int unsigned TierLfsr = 3;

  // ---------------------------------------------------------------------
  // Configuration register
  // ---------------------------------------------------------------------

  victim_mode_e                              mode_q;
  logic                                      masks_on_q;
  logic         [NumClasses-1:0][  Ways-1:0] way_mask_q;
  logic         [NumClasses-1:0][QuotaW-1:0] quota_q;
  logic         [     LfsrW-1:0]             lfsr_seed_q;
  logic                                      lfsr_load_q;

  // The seed is loaded as the pass that saw the write in T3 reaches T4
  logic         [     LfsrW-1:0]             lfsr_seed_t4_q;
  logic                                      lfsr_load_t4_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= ModeDrrip;
      masks_on_q <= 1'b0;
      way_mask_q <= '{default: WayMaskReset};
      quota_q <= '{default: QuotaReset};
      lfsr_seed_q <= LfsrSeedReset;
      lfsr_load_q <= 1'b0;
      lfsr_seed_t4_q <= LfsrSeedReset;
      lfsr_load_t4_q <= 1'b0;
    end else begin
      mode_q <= cfg_i.mode;
      masks_on_q <= cfg_i.masks_on;
      way_mask_q <= cfg_i.way_mask;
      quota_q <= cfg_i.quota;
      lfsr_seed_q <= cfg_i.lfsr_seed;
      lfsr_load_q <= cfg_i.lfsr_load;
      lfsr_seed_t4_q <= lfsr_seed_q;
      lfsr_load_t4_q <= lfsr_load_q;
    end
  end

  // ---------------------------------------------------------------------
  // T3: classification and the winning tier
  // ---------------------------------------------------------------------

  logic      requester_is_core;
  core_vec_t requester_bit;
  way_mask_t allowed;
  way_mask_t held;

  assign requester_is_core = (agent_i < AgentW'(NumCores));
  assign requester_bit = requester_is_core ? core_vec_t'(1) << agent_i[CoreW-1:0] : '0;
  assign allowed = (masks_on_q || stash_i) ? way_mask_q[cls_i] : '1;

  for (genvar w = 0; w < Ways; w++) begin : g_held
    assign held[w] = valid_i[w] && (core_valid_i[w] != '0);
  end

  // Privately held lines of each class, over all 16 ways
  logic [NumClasses-1:0][QuotaW-1:0] class_held;
  logic [NumClasses-1:0]             class_under_quota;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      class_held[c] = '0;
      for (int unsigned w = 0; w < Ways; w++) begin
        class_held[c] += QuotaW'(held[w] && (way_cls_i[w] == ClassW'(c)));
      end
      class_under_quota[c] = (class_held[c] <= quota_q[c]);
    end
  end

  way_mask_t shielded;
  way_mask_t own_only;

  for (genvar w = 0; w < Ways; w++) begin : g_shield
    assign shielded[w] = held[w] && class_under_quota[way_cls_i[w]];
    assign own_only[w] = requester_is_core && (core_valid_i[w] == requester_bit);
  end

  way_mask_t [Tiers-1:0] tier;

  always_comb begin
    tier[TierFree] = allowed & free_i;
    if (mode_q == ModeSecure) begin
      tier[TierDrrip] = allowed & valid_i & ~shielded;
      tier[TierRequester] = allowed & valid_i & shielded & own_only;
      tier[TierLfsr] = allowed & valid_i;
    end else begin
      tier[TierDrrip] = allowed & valid_i;
      tier[TierRequester] = '0;
      tier[TierLfsr] = '0;
    end
  end

  logic      [Tiers-1:0] tier_nonempty;
  logic      [Tiers-1:0] tier_win;
  logic      [      1:0] tier_index;
  logic                  any_tier;
  way_mask_t             members;

  for (genvar k = 0; k < Tiers; k++) begin : g_nonempty
    assign tier_nonempty[k] = |tier[k];
  end

  smn_lowest_one #(
      .N(Tiers)
  ) u_tier_pick (
      .in_i    (tier_nonempty),
      .onehot_o(tier_win),
      .index_o (tier_index),
      .valid_o (any_tier)
  );

  always_comb begin
    members = '0;
    for (int unsigned k = 0; k < Tiers; k++) begin
      members |= tier[k] & {Ways{tier_win[k]}};
    end
  end

  // Leader sets
  logic [5:0] set_offset;
  logic [4:0] set_group;
  logic       srrip_leader;
  logic       brrip_leader;

  assign set_offset = set_i[5:0];
  assign set_group = 5'(set_i[SetBits-1:6]);
  assign srrip_leader = (set_offset == {1'b0, set_group});
  assign brrip_leader = (set_offset == {1'b1, ~set_group});

  // T3 to T4
  logic                    t4_pass_q;
  way_mask_t               t4_members_q;
  way_mask_t               t4_candidates_q;
  logic                    t4_drrip_tier_q;
  logic                    t4_lfsr_tier_q;
  victim_tier_e            t4_tier_q;
  way_mask_t               t4_valid_q;
  rrpv_t        [Ways-1:0] t4_rrpv_q;
  way_mask_t    [     3:0] t4_rrpv_ways_q;
  core_vec_t    [Ways-1:0] t4_core_valid_q;
  way_mask_t               t4_cross_core_q;
  agent_id_t               t4_agent_q;
  class_id_t               t4_cls_q;
  logic                    t4_srrip_leader_q;
  logic                    t4_brrip_leader_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_pass_q <= 1'b0;
    end else begin
      t4_pass_q <= pass_i;
    end
  end

  always_ff @(posedge clk_i) begin
    t4_members_q <= members;
    t4_candidates_q <= members & ~locked_i;
    t4_drrip_tier_q <= tier_win[TierDrrip] || tier_win[TierRequester];
    t4_lfsr_tier_q <= tier_win[TierLfsr];
    t4_tier_q <= victim_tier_e'(tier_index);
    t4_valid_q <= valid_i;
    t4_rrpv_q <= rrpv_i;
    for (int unsigned v = 0; v < 4; v++) begin
      for (int unsigned w = 0; w < Ways; w++) begin
        t4_rrpv_ways_q[v][w] <= rrpv_i[w] == rrpv_t'(v);
      end
    end
    t4_core_valid_q <= core_valid_i;
    t4_agent_q <= agent_i;
    t4_cls_q <= cls_i;
    t4_srrip_leader_q <= srrip_leader;
    t4_brrip_leader_q <= brrip_leader;
    for (int unsigned w = 0; w < Ways; w++) begin
      t4_cross_core_q[w] <= (core_valid_i[w] & ~requester_bit) != '0;
    end
  end

  // ---------------------------------------------------------------------
  // Replacement state, updated by the pass in T5
  // ---------------------------------------------------------------------

  logic [LfsrW-1:0] lfsr_q, lfsr_d;
  logic [PselW-1:0] psel_q, psel_d;
  logic [4:0] brrip_count_q, brrip_count_d;

  logic t5_found_q;
  logic t5_step_lfsr_q;
  logic t5_psel_up_q;
  logic t5_psel_down_q;
  logic t5_brrip_q;

  function automatic logic [LfsrW-1:0] lfsr_step(logic [LfsrW-1:0] value);
    return {value[14:0], value[15] ^ value[13] ^ value[12] ^ value[10]};
  endfunction

  // A seed load wins over a step in the same cycle
  always_comb begin
    lfsr_d = lfsr_q;
    if (lfsr_load_t4_q) begin
      lfsr_d = lfsr_seed_t4_q;
    end else if (commit_i && t5_step_lfsr_q) begin
      lfsr_d = lfsr_step(lfsr_q);
    end

    psel_d = psel_q;
    if (commit_i && t5_psel_up_q && psel_q != PselMax) begin
      psel_d = psel_q + 1'b1;
    end else if (commit_i && t5_psel_down_q && psel_q != '0) begin
      psel_d = psel_q - 1'b1;
    end

    brrip_count_d = brrip_count_q;
    if (commit_i && t5_brrip_q) begin
      brrip_count_d = brrip_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lfsr_q <= LfsrSeedReset;
      psel_q <= PselReset;
      brrip_count_q <= '0;
    end else begin
      lfsr_q <= lfsr_d;
      psel_q <= psel_d;
      brrip_count_q <= brrip_count_d;
    end
  end

  // ---------------------------------------------------------------------
  // T4: choice
  // ---------------------------------------------------------------------

  // Every pick is a lowest-one over the ways laid out in priority order, so
  // the choice takes one priority network and no compare of RRPVs. The DRRIP
  // tiers put the ways of RRPV 3 first, then 2, 1 and 0, each group in way
  // order. The free tier uses the first group alone.
  localparam int unsigned Order = 4 * Ways;

  typedef logic [Order-1:0] order_t;

  function automatic order_t by_rrpv(way_mask_t ways, logic drrip, way_mask_t [3:0] rrpv_ways);
    if (!drrip) begin
      return order_t'(ways);
    end
    return {ways & rrpv_ways[0], ways & rrpv_ways[1], ways & rrpv_ways[2], ways & rrpv_ways[3]};
  endfunction

  function automatic way_mask_t fold(order_t onehot);
    way_mask_t ways;
    ways = '0;
    for (int unsigned g = 0; g < 4; g++) begin
      ways |= onehot[g*Ways+:Ways];
    end
    return ways;
  endfunction

  order_t    member_order;
  order_t    candidate_order;
  order_t    member_first;
  order_t    candidate_first;
  way_mask_t ordered_candidate;
  way_mask_t ordered_member;
  logic      found;
  logic      member_found;

  assign member_order = by_rrpv(t4_members_q, t4_drrip_tier_q, t4_rrpv_ways_q);
  assign candidate_order = by_rrpv(t4_candidates_q, t4_drrip_tier_q, t4_rrpv_ways_q);
  assign found = |t4_candidates_q;
  assign member_found = |t4_members_q;

  /* verilator lint_off PINCONNECTEMPTY */
  smn_lowest_one #(
      .N(Order)
  ) u_candidate_pick (
      .in_i    (candidate_order),
      .onehot_o(candidate_first),
      .index_o (),
      .valid_o ()
  );

  smn_lowest_one #(
      .N(Order)
  ) u_member_pick (
      .in_i    (member_order),
      .onehot_o(member_first),
      .index_o (),
      .valid_o ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ordered_candidate = fold(candidate_first);
  assign ordered_member = fold(member_first);

  // Highest RRPV of the members, from the group their first member falls in
  rrpv_t members_max;

  always_comb begin
    members_max = '0;
    for (int unsigned g = 0; g < 4; g++) begin
      if (|member_first[g*Ways+:Ways]) begin
        members_max = rrpv_t'(3 - g);
      end
    end
  end

  // Random tier: the first way at or after LFSR[3:0], else the lowest one.
  // Whether the pass in T5 steps the LFSR is known late, because it may wait
  // on a writeback entry, so we pick from both values and let commit_i
  // choose at the end. The masks of the ways at or after the start are
  // registered a cycle ahead for the value with and without that step.
  function automatic way_mask_t at_or_after(way_t start);
    return ~((way_mask_t'(1) << start) - 1'b1);
  endfunction

  localparam logic [LfsrW-1:0] StepReset = lfsr_step(LfsrSeedReset);

  way_mask_t held_mask_q;
  way_mask_t stepped_mask_q;
  way_mask_t seed_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_mask_q <= at_or_after(LfsrSeedReset[WayW-1:0]);
      stepped_mask_q <= at_or_after(StepReset[WayW-1:0]);
      seed_mask_q <= at_or_after(LfsrSeedReset[WayW-1:0]);
    end else begin
      held_mask_q <= at_or_after(lfsr_d[WayW-1:0]);
      stepped_mask_q <= at_or_after(
          {lfsr_d[2:0], lfsr_d[15] ^ lfsr_d[13] ^ lfsr_d[12] ^ lfsr_d[10]}
      );
      seed_mask_q <= at_or_after(lfsr_seed_q[WayW-1:0]);
    end
  end

  logic            use_stepped;
  way_mask_t [1:0] start_mask;
  way_mask_t [1:0] random_onehot;

  assign use_stepped   = commit_i && t5_step_lfsr_q && !lfsr_load_t4_q;
  assign start_mask[0] = lfsr_load_t4_q ? seed_mask_q : held_mask_q;
  assign start_mask[1] = stepped_mask_q;

  // The ways at or after the start come first, then all of them again
  for (genvar k = 0; k < 2; k++) begin : g_random
    logic [2*Ways-1:0] random_candidate;
    logic [2*Ways-1:0] random_member;

    /* verilator lint_off PINCONNECTEMPTY */
    smn_lowest_one #(
        .N(2 * Ways)
    ) u_candidate_pick (
        .in_i    ({t4_candidates_q, t4_candidates_q & start_mask[k]}),
        .onehot_o(random_candidate),
        .index_o (),
        .valid_o ()
    );

    smn_lowest_one #(
        .N(2 * Ways)
    ) u_member_pick (
        .in_i    ({t4_members_q, t4_members_q & start_mask[k]}),
        .onehot_o(random_member),
        .index_o (),
        .valid_o ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign random_onehot[k] = found ? random_candidate[Ways-1:0] | random_candidate[2*Ways-1:Ways] :
        random_member[Ways-1:0] | random_member[2*Ways-1:Ways];
  end

  way_mask_t way_onehot;
  way_t      way;

  assign way_onehot = t4_lfsr_tier_q ? random_onehot[use_stepped] :
      found ? ordered_candidate : ordered_member;

  always_comb begin
    way = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      way |= way_t'(w) & {WayW{way_onehot[w]}};
    end
  end

  // Insertion
  logic  brrip_policy;
  rrpv_t insert_rrpv;

  assign brrip_policy = t4_brrip_leader_q || (!t4_srrip_leader_q && psel_d[PselW-1]);
  assign insert_rrpv  = (brrip_policy && brrip_count_d != '0) ? rrpv_t'(3) : rrpv_t'(2);

  // Aging by the members' highest RRPV, saturating
  rrpv_t age;

  assign age = t4_drrip_tier_q ? RrpvMax - members_max : '0;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      if (found && way_onehot[w]) begin
        rrpv_o[w] = insert_rrpv;
      end else if (t4_valid_q[w] && found) begin
        rrpv_o[w] = (3'(t4_rrpv_q[w]) + 3'(age) > 3'(RrpvMax)) ? RrpvMax : t4_rrpv_q[w] + age;
      end else begin
        rrpv_o[w] = t4_rrpv_q[w];
      end
    end
  end

  assign found_o = found;
  assign park_o = member_found && !found;
  assign way_o = way;
  assign way_onehot_o = way_onehot;

  // ---------------------------------------------------------------------
  // T4 to T5 and the event
  // ---------------------------------------------------------------------

  core_vec_t    victim_core_valid;
  victim_tier_e t5_tier_q;
  agent_id_t    t5_agent_q;
  class_id_t    t5_cls_q;
  core_vec_t    t5_core_valid_q;
  logic         t5_evicts_q;
  logic         t5_cross_core_q;

  always_comb begin
    victim_core_valid = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      victim_core_valid |= t4_core_valid_q[w] & {NumCores{way_onehot[w]}};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t5_found_q <= 1'b0;
      t5_step_lfsr_q <= 1'b0;
      t5_psel_up_q <= 1'b0;
      t5_psel_down_q <= 1'b0;
      t5_brrip_q <= 1'b0;
    end else begin
      t5_found_q <= t4_pass_q && found;
      t5_step_lfsr_q <= t4_pass_q && found && t4_lfsr_tier_q;
      t5_psel_up_q <= t4_pass_q && found && t4_srrip_leader_q;
      t5_psel_down_q <= t4_pass_q && found && t4_brrip_leader_q;
      t5_brrip_q <= t4_pass_q && found && brrip_policy;
    end
  end

  always_ff @(posedge clk_i) begin
    t5_tier_q <= t4_tier_q;
    t5_agent_q <= t4_agent_q;
    t5_cls_q <= t4_cls_q;
    t5_core_valid_q <= victim_core_valid;
    t5_evicts_q <= |(t4_valid_q & way_onehot);
    t5_cross_core_q <= |(t4_cross_core_q & way_onehot);
  end

  always_comb begin
    event_o = '0;
    event_o.valid = commit_i && t5_evicts_q;
    event_o.tier = t5_tier_q;
    event_o.agent = t5_agent_q;
    event_o.cls = t5_cls_q;
    event_o.victim_core_valid = t5_core_valid_q;
    event_o.cross_core = t5_cross_core_q;
  end

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  `SMN_ASSERT_INIT(SetsLargeEnough, SETS >= 128 && SetBits <= SetMaxW && GroupBits <= 5)
  `SMN_ASSERT(
      TiersHoldLines,
      pass_i |-> ((tier[TierDrrip] | tier[TierRequester] | tier[TierLfsr]) & ~valid_i) == '0)
  `SMN_ASSERT(FreeNotValid, pass_i |-> (tier[TierFree] & valid_i) == '0)
  `SMN_ASSERT(TierHasMember, pass_i |-> any_tier == (members != '0))
  `SMN_ASSERT(PickOneHot, t4_pass_q && member_found |-> $onehot(way_onehot))
  `SMN_ASSERT(
      RrpvWaysOneHot,
      t4_pass_q |-> (t4_rrpv_ways_q[0] ^ t4_rrpv_ways_q[1] ^ t4_rrpv_ways_q[2] ^ t4_rrpv_ways_q[3]) == '1)
  `SMN_ASSERT(CommitOnlyFound, commit_i |-> t5_found_q)
  `SMN_ASSERT(LfsrNonzero, lfsr_q != '0)
  `SMN_ASSERT(SeedNonzero, lfsr_load_t4_q |-> lfsr_seed_t4_q != '0)
  `SMN_ASSERT(VictimUnlocked, t4_pass_q && found |-> t4_candidates_q[way])
  `SMN_ASSERT(ParkWayMember, t4_pass_q && park_o |-> t4_members_q[way])
  `SMN_ASSERT_KNOWN(EventKnown, event_o.valid)
  `SMN_COVER(RandomPick, t4_pass_q && found && t4_lfsr_tier_q)
  `SMN_COVER(RandomPickWraps, t4_pass_q && found && t4_lfsr_tier_q && !start_mask[0][way])
  `SMN_ASSERT(StartMaskMatches, start_mask[use_stepped] == at_or_after(lfsr_d[WayW-1:0]))
  `SMN_COVER(RandomPark, t4_pass_q && park_o && t4_lfsr_tier_q)
  `SMN_COVER(DrripPark, t4_pass_q && park_o && t4_drrip_tier_q)
  `SMN_COVER(OwnTier, t4_pass_q && found && t4_tier_q == TierOwn)
  `SMN_COVER(PselSaturates, psel_q == PselMax)

endmodule
