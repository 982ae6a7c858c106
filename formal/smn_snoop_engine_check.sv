// Snoop closure checker for smn_snoop_engine, used by the proof and bound into simulation

// We keep our own copy of every slot from its ports: the request it took, the cores it has sent
// a SNP to and the cores that answered. A slot must close exactly once, after all its answers
// or at its timeout, and an answer still owed after a timeout is late: it must never reach the
// slot's next snoop. A SnpInvalidate or SnpShared slot waits from the take of its last snoop at
// a core's port, and never closes before every core has taken it. Waits are counted only in
// cycles that are at least two cycles clear of an SRSP or WDAT arrival, because a stray answer
// may take the error port that a timeout record needs.
module smn_snoop_engine_check
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 48,
    parameter int unsigned SLICE_INDEX = 0,
    localparam int unsigned AgeW = 18
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic           [        15:0] timeout_i,
    input logic                          request_valid_i,
    input snoop_request_t                request_i,
    input logic                          request_ready_o,
    input logic                          done_valid_o,
    input snoop_done_t                   done_o,
    input logic                          snp_valid_o,
    input slice_snp_t                    snp_o,
    input logic                          srsp_valid_i,
    input slice_srsp_t                   srsp_i,
    input logic                          wdat_valid_i,
    input slice_wdat_t                   wdat_i,
    input taken_t         [NumCores-1:0] snp_taken_i,
    input logic                          linebuf_write_valid_o,
    input linebuf_write_t                linebuf_write_o,
    input logic                          wb_data_valid_o,
    input wb_data_t                      wb_data_o,
    input core_vec_t      [TRACKERS-1:0] owed_cores_o
);

  // Events at the ports
  logic        take;
  tracker_id_t take_slot;
  tracker_id_t snp_slot;
  core_id_t    snp_core;
  logic        answer;
  tracker_id_t answer_slot;
  core_id_t    answer_core;
  logic        answer_stash;
  logic        quiet;

  assign take = request_valid_i && request_ready_o;
  assign take_slot = request_i.tracker;
  assign snp_slot = snp_o.snp.handle.tracker;
  assign snp_core = snp_o.core;
  assign answer = srsp_valid_i && srsp_i.srsp.kind != SrspCompAck && srsp_i.srsp.handle.snoop;
  assign answer_slot = srsp_i.srsp.handle.tracker;
  assign answer_core = srsp_i.core;
  assign answer_stash = srsp_i.srsp.kind != SrspSnoop;

  // A stray answer or beat can keep the error port busy for two more cycles
  logic [1:0] arrived_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= {arrived_q[0], srsp_valid_i || wdat_valid_i};
    end
  end

  assign quiet = !srsp_valid_i && !wdat_valid_i && arrived_q == '0;

  // Our copy of the slots
  logic        [TRACKERS-1:0]           open_q;
  snp_kind_e   [TRACKERS-1:0]           kind_q;
  line_addr_t  [TRACKERS-1:0]           line_q;
  snoop_sink_e [TRACKERS-1:0]           sink_q;
  wb_id_t      [TRACKERS-1:0]           wb_id_q;
  core_vec_t   [TRACKERS-1:0]           cores_q;
  core_vec_t   [TRACKERS-1:0]           sent_q;
  core_vec_t   [TRACKERS-1:0]           answered_q;
  core_vec_t   [TRACKERS-1:0]           took_q;
  core_vec_t   [TRACKERS-1:0]           late_q;
  core_vec_t   [TRACKERS-1:0]           asked_q;
  core_vec_t   [TRACKERS-1:0]           flight_q;
  logic        [TRACKERS-1:0][AgeW-1:0] age_q;
  logic        [TRACKERS-1:0][    15:0] limit_q;

  core_vec_t   [TRACKERS-1:0]           sent_now;
  core_vec_t   [TRACKERS-1:0]           answer_now;
  logic        [TRACKERS-1:0]           done_now;
  core_vec_t   [TRACKERS-1:0]           taken_now;
  core_vec_t   [TRACKERS-1:0]           took_now;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_slot
    logic kind_fits;

    assign sent_now[t] = sent_q[t] |
        ((snp_valid_o && 32'(snp_slot) == t) ? core_vec_t'(1) << snp_core : '0);
    assign kind_fits = (kind_q[t] == SnpStash) == answer_stash;
    assign answer_now[t] = (answer && 32'(answer_slot) == t && open_q[t] && kind_fits)
        ? sent_now[t] & ~answered_q[t] & (core_vec_t'(1) << answer_core) : '0;
    assign done_now[t] = done_valid_o && 32'(done_o.tracker) == t;

    for (genvar c = 0; c < NumCores; c++) begin : g_taken
      assign taken_now[t][c] = snp_taken_i[c].valid && 32'(snp_taken_i[c].tracker) == t;
    end

    // Cores that have their snoop, by its take or their answer
    assign took_now[t] = took_q[t] | (taken_now[t] & flight_q[t]) | answer_now[t];

    // SNPs on their way to a core, from snp_valid_o to the handshake at the port
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flight_q[t] <= '0;
      end else begin
        flight_q[t] <= (flight_q[t] & ~taken_now[t])
            | ((snp_valid_o && 32'(snp_slot) == t) ? core_vec_t'(1) << snp_core : '0);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q[t] <= 1'b0;
        kind_q[t] <= SnpInvalidate;
        line_q[t] <= '0;
        sink_q[t] <= SinkDrop;
        wb_id_q[t] <= '0;
        cores_q[t] <= '0;
        sent_q[t] <= '0;
        answered_q[t] <= '0;
        took_q[t] <= '0;
        age_q[t] <= '0;
        limit_q[t] <= '0;
      end else if (take && 32'(take_slot) == t) begin
        open_q[t] <= 1'b1;
        kind_q[t] <= request_i.kind;
        line_q[t] <= request_i.line_addr;
        sink_q[t] <= request_i.sink;
        wb_id_q[t] <= request_i.wb_id;
        cores_q[t] <= request_i.cores;
        sent_q[t] <= '0;
        answered_q[t] <= '0;
        took_q[t] <= '0;
        age_q[t] <= '0;
        limit_q[t] <= timeout_i;
      end else begin
        if (done_now[t]) begin
          open_q[t] <= 1'b0;
        end
        sent_q[t] <= sent_now[t];
        answered_q[t] <= answered_q[t] | answer_now[t];
        took_q[t] <= took_now[t];
        if (open_q[t] && quiet && age_q[t] != '1) begin
          age_q[t] <= age_q[t] + 1'b1;
        end
        // A SnpStash waits afresh for its answer once its target takes it
        if (open_q[t] && kind_q[t] == SnpStash && (taken_now[t] & flight_q[t]) != '0) begin
          age_q[t] <= '0;
        end
        // Other snoops wait until every core has taken its snoop
        if (open_q[t] && kind_q[t] != SnpStash && (cores_q[t] & ~took_now[t]) != '0) begin
          age_q[t] <= '0;
        end
        if (timeout_i > limit_q[t]) begin
          limit_q[t] <= timeout_i;
        end
      end
    end

    core_vec_t answer_here;

    assign answer_here = (answer && 32'(answer_slot) == t) ? core_vec_t'(1) << answer_core : '0;

    // After a timeout the engine takes an answer of any kind as the late one, so any answer
    // settles a core's debt, even one that would have been refused before the timeout
    core_vec_t paid_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        paid_q <= '0;
      end else if (take && 32'(take_slot) == t) begin
        paid_q <= '0;
      end else begin
        paid_q <= paid_q | (sent_now[t] & answer_here);
      end
    end

    // Cores sent a snoop that was closed unanswered owe a late answer. An answer in the cycle
    // of the close is already late for the engine, so it pays its debt at once.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        late_q[t] <= '0;
      end else if (done_now[t]) begin
        late_q[t] <= (late_q[t] | (sent_q[t] & ~paid_q)) & ~answer_here;
      end else begin
        late_q[t] <= late_q[t] & ~answer_here;
      end
    end

    // Cores asked on this slot that may still owe it something
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        asked_q[t] <= '0;
      end else if (take && 32'(take_slot) == t) begin
        asked_q[t] <= asked_q[t] & owed_cores_o[t];
      end else begin
        asked_q[t] <= asked_q[t] | sent_now[t];
      end
    end
  end

  // Environment: a tracker never asks a core that still owes its slot, and a core sends snoop
  // data only for a snoop it was sent. The proof assumes these and the simulations assert them.
  // Only the owed_asked task assumes the second, because the engine takes a beat from any
  // snooped core and a stray beat from a core still queued would be counted as owed.
`ifdef FORMAL
  RequestAvoidsOwed :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      !request_valid_i || (request_i.cores & owed_cores_o[take_slot]) == '0);
`else
  RequestAvoidsOwed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !request_valid_i || (request_i.cores & owed_cores_o[take_slot]) == '0);
`endif

`ifndef FORMAL
  // A test that sends stray snoop data on purpose turns the rule off with +smn_off_DataAfterSnp
  bit data_after_snp_off;
  initial data_after_snp_off = $test$plusargs("smn_off_DataAfterSnp");
`endif

  for (genvar t = 0; t < TRACKERS; t++) begin : g_data_sent
    core_vec_t asked;
    logic      stray;

    assign asked = sent_q[t] | asked_q[t];
    assign stray = wdat_valid_i && wdat_i.wdat.handle.snoop &&
                   32'(wdat_i.wdat.handle.tracker) == t && !asked[wdat_i.agent[CoreW-1:0]];

`ifdef FORMAL
`ifdef DATA_AFTER_SNP
    DataAfterSnp :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !stray);
`endif
`else
    DataAfterSnp :
    assert property (@(posedge clk_i) disable iff (!rst_ni || data_after_snp_off) !stray);
`endif
  end

  // A handshake is reported once for each SNP we sent, and never in the cycle it leaves
  for (genvar t = 0; t < TRACKERS; t++) begin : g_taken_sent
`ifdef FORMAL
    TakenOnlySent :
    assume property (@(posedge clk_i) disable iff (!rst_ni) (taken_now[t] & ~flight_q[t]) == '0);
`else
    TakenOnlySent :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (taken_now[t] & ~flight_q[t]) == '0);
`endif
  end

  // A core answers a snoop only once it has taken it at its port. The proof assumes this and
  // the simulations assert it.
  for (genvar t = 0; t < TRACKERS; t++) begin : g_answer_taken
    logic answer_untaken;

    assign answer_untaken = answer && 32'(answer_slot) == t &&
        (((flight_q[t] & ~taken_now[t]) | (sent_now[t] & ~sent_q[t])) &
         (core_vec_t'(1) << answer_core)) != '0;

`ifdef FORMAL
    AnswerAfterTake :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !answer_untaken);
`else
    AnswerAfterTake :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !answer_untaken);
`endif
  end

  // A slot takes one request at a time
  RequestOnClosedSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !take || !open_q[take_slot] || done_now[take_slot]);

  // Every SNP belongs to the open request of its slot and goes once to each of its cores
  SnpOfOpenSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !snp_valid_o || (32'(snp_slot) < TRACKERS && open_q[snp_slot] && snp_o.snp.handle.snoop));
  SnpToSnoopedCore :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !snp_valid_o || (cores_q[snp_slot][snp_core] && !sent_q[snp_slot][snp_core]));
  SnpOfRequestedLine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !snp_valid_o || (snp_o.snp.line_addr == line_q[snp_slot] &&
                       snp_o.snp.kind == kind_q[snp_slot] &&
                       32'(snp_o.snp.slice) == SLICE_INDEX));

  // Closed exactly once, and cleanly only once every snooped core has answered
  DoneOfOpenSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !done_valid_o || (32'(done_o.tracker) < TRACKERS && open_q[done_o.tracker]));
  CleanDoneAnswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !done_valid_o || done_o.error ||
      (cores_q[done_o.tracker] & ~answered_q[done_o.tracker]) == '0);
  ClosedOnlyTaken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !done_valid_o || kind_q[done_o.tracker] == SnpStash ||
      (cores_q[done_o.tracker] & ~took_q[done_o.tracker]) == '0);
  KeptOnlyAnswered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !done_valid_o || (done_o.kept & ~answered_q[done_o.tracker]) == '0);

  // Data reaches a sink only for the open snoop of its slot, from a core that snoop asked
  LineBufferDataOfOpenSnoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !linebuf_write_valid_o || (32'(linebuf_write_o.tracker) < TRACKERS &&
          open_q[linebuf_write_o.tracker] && sink_q[linebuf_write_o.tracker] == SinkLineBuffer &&
          wdat_i.wdat.handle.tracker == linebuf_write_o.tracker &&
          cores_q[linebuf_write_o.tracker][wdat_i.agent[CoreW-1:0]] &&
          !late_q[linebuf_write_o.tracker][wdat_i.agent[CoreW-1:0]]));
  WritebackDataOfOpenSnoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !wb_data_valid_o || (32'(wdat_i.wdat.handle.tracker) < TRACKERS &&
          open_q[wdat_i.wdat.handle.tracker] &&
          sink_q[wdat_i.wdat.handle.tracker] == SinkWriteback &&
          wb_data_o.wb_id == wb_id_q[wdat_i.wdat.handle.tracker] &&
          cores_q[wdat_i.wdat.handle.tracker][wdat_i.agent[CoreW-1:0]] &&
          !late_q[wdat_i.wdat.handle.tracker][wdat_i.agent[CoreW-1:0]]));

  // Late answers and what is owed
  for (genvar t = 0; t < TRACKERS; t++) begin : g_owed
    NoLateAnswerTaken :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (answer_now[t] & late_q[t]) == '0);

    // Each of these two has a proof task of its own, to keep the main proof short. A SNP that
    // leaves in the cycle of its timeout is owed from that cycle, hence sent_now.
`ifndef SKIP_OWED_LATE
    LateAnswerOwed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (late_q[t] & ~owed_cores_o[t]) == '0);
`endif
`ifndef SKIP_OWED_ASKED
    OwedOnlyAsked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (owed_cores_o[t] & ~(asked_q[t] | sent_now[t])) == '0);
`endif

    // Every wait ends within the timeout plus one turn of the done arbiter, and a SnpStash
    // starts its wait again when its target takes it
    WaitBounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !open_q[t] || limit_q[t] == '0 ||
        32'(age_q[t]) <= 32'(limit_q[t]) + TRACKERS + 2);
  end

`ifdef FORMAL
  // The proof must reach a late answer, a slot closed by its timeout and a SnpStash taken by
  // its target, and the case each property checks: a slot taken again as it closes, a clean
  // close after two answers with a core kept, data into either sink, a core owing a slot, and a
  // wait at its limit
  SlotReusedAtClose :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      take && open_q[take_slot] && done_now[take_slot]);
  CleanCloseTwoCores :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !done_o.error && cores_q[done_o.tracker] == core_vec_t'(3) &&
      done_o.kept != '0);
  DataToLineBuffer :
  cover property (@(posedge clk_i) disable iff (!rst_ni) linebuf_write_valid_o);
  DataToWriteback :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wb_data_valid_o);
  CoreOwes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) late_q[0] != '0 && owed_cores_o[0] != '0);
  WaitAtLimit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      open_q[0] && limit_q[0] != '0 && 32'(age_q[0]) >= 32'(limit_q[0]));
  StashTaken :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      open_q[0] && kind_q[0] == SnpStash && (taken_now[0] & flight_q[0]) != '0);
  LateAnswerArrives :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      answer && answer_slot == '0 && late_q[0][answer_core]);
  TimeoutClose :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && done_o.error && done_o.tracker == '0 && cores_q[0] == core_vec_t'(3) &&
      kind_q[0] != SnpStash && answered_q[0] == core_vec_t'(1));
  StashTimeoutUnsent :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && done_o.error && done_o.tracker == '0 && kind_q[0] == SnpStash &&
      sent_q[0] == '0);
`endif

endmodule

`ifndef FORMAL
bind smn_snoop_engine smn_snoop_engine_check #(
    .TRACKERS   (TRACKERS),
    .SLICE_INDEX(SLICE_INDEX)
) u_snoop_engine_check (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .timeout_i            (cfg_i.timeout),
    .request_valid_i      (request_valid_i),
    .request_i            (request_i),
    .request_ready_o      (request_ready_o),
    .done_valid_o         (done_valid_o),
    .done_o               (done_o),
    .snp_valid_o          (snp_valid_o),
    .snp_o                (snp_o),
    .srsp_valid_i         (srsp_valid_i),
    .srsp_i               (srsp_i),
    .wdat_valid_i         (wdat_valid_i),
    .wdat_i               (wdat_i),
    .snp_taken_i          (snp_taken_i),
    .linebuf_write_valid_o(linebuf_write_valid_o),
    .linebuf_write_o      (linebuf_write_o),
    .wb_data_valid_o      (wb_data_valid_o),
    .wb_data_o            (wb_data_o),
    .owed_cores_o         (owed_cores_o)
);
`endif
