// Equivalence harness of smn_snoop_engine and a mutated copy: same free inputs after one reset cycle

module smn_snoop_engine_equiv
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input slice_cfg_t                    cfg_i,
    input logic                          request_valid_i,
    input snoop_request_t                request_i,
    input grant_t                        snp_grant_i,
    input logic                          srsp_valid_i,
    input slice_srsp_t                   srsp_i,
    input logic                          wdat_valid_i,
    input slice_wdat_t                   wdat_i,
    input taken_t         [NumCores-1:0] snp_taken_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  typedef struct packed {
    logic                     request_ready;
    logic                     done_valid;
    snoop_done_t              done;
    core_vec_t                snp_pending;
    logic                     snp_valid;
    slice_snp_t               snp;
    logic [TRACKERS-1:0]      take_wait;
    logic                     linebuf_write_valid;
    linebuf_write_t           linebuf_write;
    logic                     wb_data_valid;
    wb_data_t                 wb_data;
    core_vec_t [TRACKERS-1:0] owed_cores;
    logic                     late_accept_valid;
    tracker_id_t              late_accept_tracker;
    error_event_t             error_event;
  } outputs_t;

  outputs_t original, mutated;

  smn_snoop_engine #(
      .TRACKERS(TRACKERS)
  ) u_original (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .request_valid_i      (request_valid_i),
      .request_i            (request_i),
      .request_ready_o      (original.request_ready),
      .done_valid_o         (original.done_valid),
      .done_o               (original.done),
      .snp_pending_o        (original.snp_pending),
      .snp_grant_i          (snp_grant_i),
      .snp_valid_o          (original.snp_valid),
      .snp_o                (original.snp),
      .srsp_valid_i         (srsp_valid_i),
      .srsp_i               (srsp_i),
      .wdat_valid_i         (wdat_valid_i),
      .wdat_i               (wdat_i),
      .snp_taken_i          (snp_taken_i),
      .take_wait_o          (original.take_wait),
      .linebuf_write_valid_o(original.linebuf_write_valid),
      .linebuf_write_o      (original.linebuf_write),
      .wb_data_valid_o      (original.wb_data_valid),
      .wb_data_o            (original.wb_data),
      .owed_cores_o         (original.owed_cores),
      .late_accept_valid_o  (original.late_accept_valid),
      .late_accept_tracker_o(original.late_accept_tracker),
      .error_event_o        (original.error_event)
  );

  smn_snoop_engine_mutant #(
      .TRACKERS(TRACKERS)
  ) u_mutated (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_i),
      .request_valid_i      (request_valid_i),
      .request_i            (request_i),
      .request_ready_o      (mutated.request_ready),
      .done_valid_o         (mutated.done_valid),
      .done_o               (mutated.done),
      .snp_pending_o        (mutated.snp_pending),
      .snp_grant_i          (snp_grant_i),
      .snp_valid_o          (mutated.snp_valid),
      .snp_o                (mutated.snp),
      .srsp_valid_i         (srsp_valid_i),
      .srsp_i               (srsp_i),
      .wdat_valid_i         (wdat_valid_i),
      .wdat_i               (wdat_i),
      .snp_taken_i          (snp_taken_i),
      .take_wait_o          (mutated.take_wait),
      .linebuf_write_valid_o(mutated.linebuf_write_valid),
      .linebuf_write_o      (mutated.linebuf_write),
      .wb_data_valid_o      (mutated.wb_data_valid),
      .wb_data_o            (mutated.wb_data),
      .owed_cores_o         (mutated.owed_cores),
      .late_accept_valid_o  (mutated.late_accept_valid),
      .late_accept_tracker_o(mutated.late_accept_tracker),
      .error_event_o        (mutated.error_event)
  );

  // Payloads count only beside their valid, since the SNP register has no reset
  logic same_control, same_payload;

  assign same_control = original.request_ready == mutated.request_ready &&
      original.done_valid == mutated.done_valid && original.snp_pending == mutated.snp_pending &&
      original.snp_valid == mutated.snp_valid &&
      original.linebuf_write_valid == mutated.linebuf_write_valid &&
      original.wb_data_valid == mutated.wb_data_valid &&
      original.owed_cores == mutated.owed_cores && original.error_event == mutated.error_event &&
      original.late_accept_valid == mutated.late_accept_valid &&
      original.take_wait == mutated.take_wait;
  assign same_payload = (!original.done_valid || original.done == mutated.done) &&
      (!original.late_accept_valid ||
       original.late_accept_tracker == mutated.late_accept_tracker) &&
      (!original.snp_valid || original.snp == mutated.snp) &&
      (!original.linebuf_write_valid || original.linebuf_write == mutated.linebuf_write) &&
      (!original.wb_data_valid || original.wb_data == mutated.wb_data);

  SameOutputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_control && same_payload);


  // Every register but the timer matches, and the timer does wherever it can be read. This
  // makes the equivalence provable by induction at depth 1.
  logic same_state;
  logic [TRACKERS-1:0] same_timer;

  assign same_state = u_original.active_q == u_mutated.active_q &&
      u_original.kind_q == u_mutated.kind_q &&
      u_original.opcode_q == u_mutated.opcode_q &&
      u_original.line_q == u_mutated.line_q &&
      u_original.sink_q == u_mutated.sink_q &&
      u_original.wb_id_q == u_mutated.wb_id_q &&
      u_original.snooped_q == u_mutated.snooped_q &&
      u_original.waiting_q == u_mutated.waiting_q &&
      u_original.untaken_q == u_mutated.untaken_q &&
      u_original.kept_q == u_mutated.kept_q &&
      u_original.data_announced_q == u_mutated.data_announced_q &&
      u_original.data_core_valid_q == u_mutated.data_core_valid_q &&
      u_original.data_core_q == u_mutated.data_core_q &&
      u_original.beats_q == u_mutated.beats_q &&
      u_original.odd_q == u_mutated.odd_q &&
      u_original.timed_out_q == u_mutated.timed_out_q &&
      u_original.owed_answer_q == u_mutated.owed_answer_q &&
      u_original.owed_beats_q == u_mutated.owed_beats_q &&
      u_original.owed_core_q == u_mutated.owed_core_q &&
      u_original.send_q == u_mutated.send_q &&
      u_original.u_snp_offer.pick_q == u_mutated.u_snp_offer.pick_q &&
      u_original.u_snp_offer.picked_q == u_mutated.u_snp_offer.picked_q &&
      u_original.u_snp_offer.offer_q == u_mutated.u_snp_offer.offer_q &&
      u_original.u_snp_offer.pending_q == u_mutated.u_snp_offer.pending_q &&
      u_original.u_snp_offer.head_q == u_mutated.u_snp_offer.head_q &&
      u_original.u_snp_offer.head_valid_q == u_mutated.u_snp_offer.head_valid_q &&
      u_original.u_snp_offer.member_q == u_mutated.u_snp_offer.member_q &&
      u_original.u_snp_offer.group_q == u_mutated.u_snp_offer.group_q &&
      u_original.u_snp_offer.held_q == u_mutated.u_snp_offer.held_q &&
      u_original.u_snp_offer.held_dest_q == u_mutated.u_snp_offer.held_dest_q &&
      u_original.snp_valid_q == u_mutated.snp_valid_q &&
      u_original.done_valid_q == u_mutated.done_valid_q &&
      u_original.done_q == u_mutated.done_q &&
      u_original.taken_q == u_mutated.taken_q &&
      u_original.u_done_arb.mask_q == u_mutated.u_done_arb.mask_q &&
      u_original.u_error_record.first_q == u_mutated.u_error_record.first_q &&
      u_original.u_error_record.second_q == u_mutated.u_error_record.second_q &&
      u_original.u_error_record.held_q == u_mutated.u_error_record.held_q &&
      u_original.u_error_record.event_q == u_mutated.u_error_record.event_q &&
      u_original.u_error_record.lost_q == u_mutated.u_error_record.lost_q &&
      u_original.timeout_slot_valid_q == u_mutated.timeout_slot_valid_q &&
      u_original.timeout_slot_q == u_mutated.timeout_slot_q &&
      u_original.timeout_valid_q == u_mutated.timeout_valid_q &&
      (!u_original.timeout_valid_q || (u_original.timeout_silent_q == u_mutated.timeout_silent_q &&
       u_original.timeout_opcode_q == u_mutated.timeout_opcode_q &&
       u_original.timeout_line_q == u_mutated.timeout_line_q)) &&
      (!u_original.snp_valid_q || u_original.snp_q == u_mutated.snp_q);

  // Each destination's registered valid is the OR of its pick, as in the design
  logic [NumCores-1:0] picked_matches;

  for (genvar d = 0; d < NumCores; d++) begin : g_picked
    assign picked_matches[d] =
        u_original.u_snp_offer.picked_q[d] == |u_original.u_snp_offer.pick_q[d];
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_timer
    assign same_timer[t] = !(u_original.active_q[t] && !u_original.complete[t]) ||
        u_original.timer_q[t] == u_mutated.timer_q[t];
  end

  SameState :
  assert property (@(posedge clk_i) disable iff (!rst_ni) same_state && &same_timer &&
                   &picked_matches);

  // The cover task must reach a cycle in which the copy's timer has moved apart from the design's
  TimersApart :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_original.timer_q[0] != u_mutated.timer_q[0]);

endmodule
