// Two-level round-robin pick of one tracker's message
//
// Each group of GROUP trackers picks one request round robin into a slot of
// its own, and the output is picked round robin among the full slots
// straight from their flops. A tracker is issued when its message enters the
// slot, so an idle port still delivers it in the cycle after the request.

`include "smn_assert.svh"

module smn_tracker_port #(
    parameter type T = logic,
    parameter int unsigned N = 4,
    parameter int unsigned GROUP = 8,
    // A second slot per group for the requests flagged in urgent_i, which
    // go out first
    parameter bit URGENT = 1'b0,
    // Issue a tracker only when its slot is taken. The slot then follows
    // the tracker's request and payload, and is dropped when the request
    // goes away first.
    parameter bit ISSUE_AT_TAKE = 1'b0,
    // Register the pick among the slots once more. data_o is then zero
    // while valid_o is low.
    parameter bit REGISTERED = 1'b0
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] request_i,
    input  logic [N-1:0] urgent_i,
    // A slot whose tracker is blocked waits
    input  logic [N-1:0] block_i,
    input  T     [N-1:0] data_i,
    output logic [N-1:0] issued_o,
    // Trackers whose message waits past this cycle, and, from flops alone,
    // those with a message in a slot
    output logic [N-1:0] pending_o,
    output logic [N-1:0] queued_o,
    output logic         valid_o,
    output T             data_o,
    input  logic         ready_i
);

  localparam int unsigned Groups = (N + GROUP - 1) / GROUP;
  localparam int unsigned Classes = URGENT ? 2 : 1;
  localparam int unsigned Slots = Groups * Classes;
  localparam int unsigned SlotIndexW = (Slots > 1) ? unsigned'($clog2(Slots)) : 1;

  logic [  Slots-1:0]            slot_valid_q;
  T     [  Slots-1:0]            slot_data_q;
  logic [  Slots-1:0][GROUP-1:0] slot_member_q;
  logic [  Slots-1:0]            slot_load;
  logic [  Slots-1:0]            slot_take;
  logic [  Slots-1:0]            slot_blocked;
  logic [  Slots-1:0]            slot_live;
  logic [Classes-1:0][    N-1:0] issued_by_class;
  logic [Classes-1:0][    N-1:0] pending_by_class;
  logic [Classes-1:0][    N-1:0] queued_by_class;

  // Group picks into the slots
  for (genvar c = 0; c < Classes; c++) begin : g_class
    for (genvar g = 0; g < Groups; g++) begin : g_group
      localparam int unsigned First = g * GROUP;
      localparam int unsigned Size = (N - First < GROUP) ? N - First : GROUP;
      localparam int unsigned Slot = c * Groups + g;
      localparam int unsigned IndexW = (Size > 1) ? unsigned'($clog2(Size)) : 1;

      logic [  Size-1:0] members;
      logic [  Size-1:0] grant;
      logic [IndexW-1:0] unused_grant_index;
      logic              any_request;
      T                  picked;

      if (!URGENT) begin : g_all
        assign members = request_i[First+:Size];
      end else if (c == 0) begin : g_urgent
        assign members = request_i[First+:Size] & urgent_i[First+:Size];
      end else begin : g_normal
        assign members = request_i[First+:Size] & ~urgent_i[First+:Size];
      end

      assign slot_load[Slot] = !slot_live[Slot] || slot_take[Slot];

      smn_rr_arb #(
          .N(Size)
      ) u_arb (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .req_i        (members),
          .advance_i    (slot_load[Slot]),
          .grant_o      (grant),
          .grant_index_o(unused_grant_index),
          .valid_o      (any_request)
      );

      assign slot_blocked[Slot] = |(slot_member_q[Slot][Size-1:0] & block_i[First+:Size]);
      assign queued_by_class[c][First+:Size] = slot_valid_q[Slot] ? slot_member_q[Slot][Size-1:0]
          : '0;
      assign pending_by_class[c][First+:Size] =
          (slot_live[Slot] && (REGISTERED || !slot_take[Slot])) ? slot_member_q[Slot][Size-1:0] : '0;

      smn_onehot_mux #(
          .N(Size),
          .T(T)
      ) u_select (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .in_i    (data_i[First+:Size]),
          .select_i(grant),
          .out_o   (picked)
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          slot_valid_q[Slot] <= 1'b0;
        end else if (slot_load[Slot]) begin
          slot_valid_q[Slot] <= any_request;
        end
      end

      if (!ISSUE_AT_TAKE) begin : g_issue_at_load
        assign slot_live[Slot] = slot_valid_q[Slot];
        assign issued_by_class[c][First+:Size] = slot_load[Slot] ? grant : '0;

        always_ff @(posedge clk_i) begin
          if (slot_load[Slot] && any_request) begin
            slot_data_q[Slot]   <= picked;
            slot_member_q[Slot] <= GROUP'(grant);
          end
        end
      end else begin : g_issue_at_take
        T current;

        assign slot_live[Slot] = slot_valid_q[Slot] && |(slot_member_q[Slot][Size-1:0] & members);
        assign issued_by_class[c][First+:Size] = slot_take[Slot] ? slot_member_q[Slot][Size-1:0]
            : '0;

        smn_onehot_mux #(
            .N(Size),
            .T(T)
        ) u_current (
            .clk_i   (clk_i),
            .rst_ni  (rst_ni),
            .in_i    (data_i[First+:Size]),
            .select_i(slot_live[Slot] ? slot_member_q[Slot][Size-1:0] : '0),
            .out_o   (current)
        );

        // The payload is taken again every cycle, so a take sees what the
        // tracker asked for one cycle before
        always_ff @(posedge clk_i) begin
          if (slot_load[Slot] && any_request) begin
            slot_data_q[Slot]   <= picked;
            slot_member_q[Slot] <= GROUP'(grant);
          end else if (slot_live[Slot]) begin
            slot_data_q[Slot] <= current;
          end
        end
      end
    end
  end

  always_comb begin
    issued_o  = '0;
    pending_o = '0;
    queued_o  = '0;
    for (int unsigned c = 0; c < Classes; c++) begin
      issued_o |= issued_by_class[c];
      pending_o |= pending_by_class[c];
      queued_o |= queued_by_class[c];
    end
  end

  // Pick among the slots
  logic [     Slots-1:0] offered;
  logic [     Slots-1:0] candidates;
  logic [     Slots-1:0] slot_request;
  logic [     Slots-1:0] slot_grant;
  logic [SlotIndexW-1:0] unused_slot_index;
  logic                  unused_slot_any;
  logic                  held_q;
  logic [     Slots-1:0] held_grant_q;

  assign offered = slot_live & ~slot_blocked;

  if (URGENT) begin : g_first_urgent
    assign candidates = |offered[Groups-1:0] ? {{Groups{1'b0}}, offered[Groups-1:0]} : offered;
  end else begin : g_first_any
    logic unused_urgent;
    assign unused_urgent = ^urgent_i;
    assign candidates = offered;
  end

  logic advance;
  T     picked_slot;

  smn_rr_arb #(
      .N(Slots)
  ) u_slot_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (slot_request),
      .advance_i    (advance),
      .grant_o      (slot_grant),
      .grant_index_o(unused_slot_index),
      .valid_o      (unused_slot_any)
  );

  assign slot_take = advance ? slot_grant : '0;

  smn_onehot_mux #(
      .N(Slots),
      .T(T)
  ) u_output (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .in_i    (slot_data_q),
      .select_i(slot_grant),
      .out_o   (picked_slot)
  );

  if (!REGISTERED) begin : g_from_slots
    // A message that waits on ready_i keeps its slot, so that a slot filled
    // later cannot change data_o under the handshake
    assign slot_request = held_q ? (held_grant_q & slot_live) : candidates;
    assign advance = ready_i;
    assign valid_o = |slot_request;
    assign data_o = picked_slot;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        held_q       <= 1'b0;
        held_grant_q <= '0;
      end else begin
        held_q       <= valid_o && !ready_i;
        held_grant_q <= slot_grant;
      end
    end
  end else begin : g_from_register
    logic out_valid_q;
    T     out_data_q;

    assign slot_request = candidates;
    assign advance = !out_valid_q || ready_i;
    assign held_q = 1'b0;
    assign held_grant_q = '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q <= 1'b0;
      end else if (advance) begin
        out_valid_q <= |slot_request;
      end
    end

    // Zero when empty, so that a field of the message can leave the slice
    // straight from this flop as a valid of its own
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_data_q <= '0;
      end else if (advance) begin
        out_data_q <= (|slot_request) ? picked_slot : '0;
      end
    end

    assign valid_o = out_valid_q;
    assign data_o  = out_data_q;
  end

  `SMN_ASSERT(OutputKnown, valid_o |-> !$isunknown(data_o))
  if (!ISSUE_AT_TAKE) begin : g_held_checks
    `SMN_ASSERT(HeldUntilReady, valid_o && !ready_i |=> valid_o && $stable(data_o))
    `SMN_ASSERT(HeldSlotFull, held_q |-> (held_grant_q & slot_valid_q) != '0)
  end
  `SMN_ASSERT(IssuedAsked, (issued_o & ~request_i) == '0)
  `SMN_ASSERT(TakeFromFull, (slot_take & ~slot_valid_q) == '0)

endmodule
