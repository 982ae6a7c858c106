// Snoop engine of one slice
//
// Each tracker has one snoop slot: the kind, line and data sink in a register,
// and a column in a core-by-tracker matrix of snoops still to send. A core's
// SNP output picks round robin among its pending column bits. Answers and
// snoop data are matched to the slot by handle and core; data is steered at
// once to the slot's sink, and the slot reports done when every snooped core
// has answered and any data it announced has arrived, or when it times out.
// The timer of a slot waits until every snooped core has taken its snoop at
// its port, and a SnpStash's answer wait starts again when the target takes
// it.

`include "smn_assert.svh"

module smn_snoop_engine
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 48,
    parameter int unsigned SLICE_INDEX = 0
) (
    input logic       clk_i,
    input logic       rst_ni,
    input slice_cfg_t cfg_i,

    // Requests from the trackers
    input  logic           request_valid_i,
    input  snoop_request_t request_i,
    output logic           request_ready_o,
    output logic           done_valid_o,
    output snoop_done_t    done_o,

    // SNP toward the router
    output core_vec_t  snp_pending_o,
    input  grant_t     snp_grant_i,
    output logic       snp_valid_o,
    output slice_snp_t snp_o,

    // Answers and snoop data from the cores
    input logic        srsp_valid_i,
    input slice_srsp_t srsp_i,
    input logic        wdat_valid_i,
    input slice_wdat_t wdat_i,

    // SNP handshakes at the core ports for our snoops, and the slots whose
    // snoops are not all taken yet
    input  taken_t [NumCores-1:0] snp_taken_i,
    output logic   [TRACKERS-1:0] take_wait_o,

    // Data sinks
    output logic           linebuf_write_valid_o,
    output linebuf_write_t linebuf_write_o,
    output logic           wb_data_valid_o,
    output wb_data_t       wb_data_o,

    // Cores that still owe each slot an answer or data after a timeout
    output core_vec_t [TRACKERS-1:0] owed_cores_o,

    // A stash accept that came after its slot timed out
    output logic        late_accept_valid_o,
    output tracker_id_t late_accept_tracker_o,

    output error_event_t error_event_o
);

  localparam int unsigned TrackerBits = (TRACKERS > 1) ? unsigned'($clog2(TRACKERS)) : 1;
  localparam int unsigned OpcodeW = $bits(opcode_e);

  // ---------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------

  logic        [TRACKERS-1:0]               active_q;
  snp_kind_e   [TRACKERS-1:0]               kind_q;
  opcode_e     [TRACKERS-1:0]               opcode_q;
  line_addr_t  [TRACKERS-1:0]               line_q;
  snoop_sink_e [TRACKERS-1:0]               sink_q;
  wb_id_t      [TRACKERS-1:0]               wb_id_q;
  core_vec_t   [TRACKERS-1:0]               snooped_q;
  core_vec_t   [TRACKERS-1:0]               waiting_q;
  core_vec_t   [TRACKERS-1:0]               untaken_q;
  core_vec_t   [TRACKERS-1:0]               kept_q;
  logic        [TRACKERS-1:0]               data_announced_q;
  logic        [TRACKERS-1:0]               data_core_valid_q;
  core_id_t    [TRACKERS-1:0]               data_core_q;
  logic        [TRACKERS-1:0][         1:0] beats_q;
  logic        [TRACKERS-1:0]               odd_q;
  logic        [TRACKERS-1:0]               timed_out_q;
  logic        [TRACKERS-1:0][        15:0] timer_q;

  // Answers and data still owed after a timeout
  core_vec_t   [TRACKERS-1:0]               owed_answer_q;
  logic        [TRACKERS-1:0][         1:0] owed_beats_q;
  core_id_t    [TRACKERS-1:0]               owed_core_q;

  // Snoops still to send, by core
  logic        [NumCores-1:0][TRACKERS-1:0] send_q;

  // Padded views of the slots, so that a read by a slot index never passes
  // the last tracker
  localparam int unsigned Slots = 1 << TrackerBits;

  logic        [   Slots-1:0]            active_at;
  logic        [   Slots-1:0]            timed_out_at;
  snp_kind_e   [   Slots-1:0]            kind_at;
  snoop_sink_e [   Slots-1:0]            sink_at;
  wb_id_t      [   Slots-1:0]            wb_id_at;
  core_vec_t   [   Slots-1:0]            snooped_at;
  core_vec_t   [   Slots-1:0]            waiting_at;
  logic        [   Slots-1:0]            data_core_valid_at;
  core_id_t    [   Slots-1:0]            data_core_at;
  logic        [   Slots-1:0][      1:0] beats_at;
  line_addr_t  [   Slots-1:0]            line_at;
  core_vec_t   [   Slots-1:0]            owed_answer_at;
  logic        [   Slots-1:0][      1:0] owed_beats_at;
  core_id_t    [   Slots-1:0]            owed_core_at;
  logic        [NumCores-1:0][Slots-1:0] send_at;

  for (genvar t = 0; t < Slots; t++) begin : g_view
    if (t < TRACKERS) begin : g_live
      assign active_at[t] = active_q[t];
      assign timed_out_at[t] = timed_out_q[t];
      assign kind_at[t] = kind_q[t];
      assign sink_at[t] = sink_q[t];
      assign wb_id_at[t] = wb_id_q[t];
      assign snooped_at[t] = snooped_q[t];
      assign waiting_at[t] = waiting_q[t];
      assign data_core_valid_at[t] = data_core_valid_q[t];
      assign data_core_at[t] = data_core_q[t];
      assign beats_at[t] = beats_q[t];
      assign line_at[t] = line_q[t];
      assign owed_answer_at[t] = owed_answer_q[t];
      assign owed_beats_at[t] = owed_beats_q[t];
      assign owed_core_at[t] = owed_core_q[t];
      for (genvar c = 0; c < NumCores; c++) begin : g_send
        assign send_at[c][t] = send_q[c][t];
      end
    end else begin : g_pad
      assign active_at[t] = 1'b0;
      assign timed_out_at[t] = 1'b0;
      assign kind_at[t] = SnpInvalidate;
      assign sink_at[t] = SinkDrop;
      assign wb_id_at[t] = '0;
      assign snooped_at[t] = '0;
      assign waiting_at[t] = '0;
      assign data_core_valid_at[t] = 1'b0;
      assign data_core_at[t] = '0;
      assign beats_at[t] = '0;
      assign line_at[t] = '0;
      assign owed_answer_at[t] = '0;
      assign owed_beats_at[t] = '0;
      assign owed_core_at[t] = '0;
      for (genvar c = 0; c < NumCores; c++) begin : g_send
        assign send_at[c][t] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------

  logic [TrackerBits-1:0] request_slot;
  logic                   request_take;

  assign request_slot = TrackerBits'(request_i.tracker);
  assign request_ready_o = !active_at[request_slot];
  assign request_take = request_valid_i && request_ready_o;

  // ---------------------------------------------------------------------
  // Answers
  // ---------------------------------------------------------------------

  // Every SRSP but CompAck answers a snoop: SrspSnoop for SnpInvalidate and
  // SnpShared, an accept or decline for SnpStash
  logic                       answer_valid;
  logic     [TrackerBits-1:0] answer_slot;
  core_id_t                   answer_core;
  logic                       answer_in_range;
  logic                       answer_stash;
  logic                       answer_announces;
  logic                       answer_expected;
  logic                       answer_take;
  logic                       answer_late;

  assign answer_valid = srsp_valid_i && (srsp_i.srsp.kind != SrspCompAck);
  assign answer_slot = TrackerBits'(srsp_i.srsp.handle.tracker);
  assign answer_core = srsp_i.core;
  assign answer_stash = (srsp_i.srsp.kind != SrspSnoop);
  assign answer_announces = !answer_stash && srsp_i.srsp.data_follows;
  assign answer_in_range = srsp_i.srsp.handle.snoop && (32'(srsp_i.srsp.handle.tracker) < TRACKERS);
  assign answer_expected = answer_in_range
      && active_at[answer_slot] && !timed_out_at[answer_slot]
      && waiting_at[answer_slot][answer_core]
      && !send_at[answer_core][answer_slot]
      && ((kind_at[answer_slot] == SnpStash) == answer_stash)
      && !(answer_announces && data_core_valid_at[answer_slot]
           && data_core_at[answer_slot] != answer_core);
  assign answer_take = answer_valid && answer_expected;
  assign answer_late = answer_valid && !answer_expected && answer_in_range
      && owed_answer_at[answer_slot][answer_core];

  // The owing core must be the one the slot's SnpStash went to, because a
  // core can still owe the same slot the answer to an earlier SnpInvalidate
  assign late_accept_valid_o = answer_late && (srsp_i.srsp.kind == SrspStashAccept)
      && (kind_at[answer_slot] == SnpStash) && snooped_at[answer_slot][answer_core];
  assign late_accept_tracker_o = tracker_id_t'(answer_slot);

  // A state the snoop kind does not allow is taken as I (a decline for a
  // stash offer) and logged; data it announces is taken as usual
  logic answer_malformed;
  logic answer_keeps;

  always_comb begin
    case (kind_at[answer_slot])
      SnpInvalidate: answer_malformed = (srsp_i.srsp.state != PrivI);
      SnpShared: answer_malformed = !(srsp_i.srsp.state inside {PrivI, PrivS});
      default: answer_malformed = (srsp_i.srsp.state != PrivI) || srsp_i.srsp.data_follows;
    endcase
  end

  assign answer_keeps = !answer_malformed
      && (((kind_at[answer_slot] == SnpShared) && (srsp_i.srsp.state == PrivS))
          || ((kind_at[answer_slot] == SnpStash) && (srsp_i.srsp.kind == SrspStashAccept)));

  // ---------------------------------------------------------------------
  // Snoop data, which may come before its answer
  // ---------------------------------------------------------------------

  logic                       data_valid;
  logic     [TrackerBits-1:0] data_slot;
  core_id_t                   data_core;
  logic                       data_expected;
  logic                       data_take;

  assign data_valid = wdat_valid_i && wdat_i.wdat.handle.snoop;
  assign data_slot  = TrackerBits'(wdat_i.wdat.handle.tracker);
  assign data_core  = wdat_i.agent[CoreW-1:0];
  logic data_in_range;
  logic data_late;

  assign data_in_range = (wdat_i.agent < AgentW'(NumCores))
      && (32'(wdat_i.wdat.handle.tracker) < TRACKERS);
  assign data_expected = data_in_range
      && active_at[data_slot] && !timed_out_at[data_slot]
      && (kind_at[data_slot] != SnpStash)
      && snooped_at[data_slot][data_core]
      && (!data_core_valid_at[data_slot] || data_core_at[data_slot] == data_core)
      && !beats_at[data_slot][wdat_i.wdat.beat];
  assign data_take = data_valid && data_expected;
  assign data_late = data_valid && !data_expected && data_in_range
      && owed_beats_at[data_slot][wdat_i.wdat.beat] && (owed_core_at[data_slot] == data_core);

  always_comb begin
    linebuf_write_valid_o = 1'b0;
    wb_data_valid_o = 1'b0;
    if (data_take) begin
      linebuf_write_valid_o = (sink_at[data_slot] == SinkLineBuffer);
      wb_data_valid_o = (sink_at[data_slot] == SinkWriteback);
    end
  end

  assign linebuf_write_o = '{
          tracker: wdat_i.wdat.handle.tracker,
          beat: wdat_i.wdat.beat,
          data: wdat_i.wdat.data,
          error: 1'b0
      };
  assign wb_data_o = '{
          wb_id: wb_id_at[data_slot],
          beat: wdat_i.wdat.beat,
          data: wdat_i.wdat.data
      };

  // ---------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------

  logic [TRACKERS-1:0] complete;
  logic [TRACKERS-1:0] expired;
  logic [TRACKERS-1:0] restart;
  logic [TRACKERS-1:0] held;
  logic [TRACKERS-1:0] done_grant;
  logic [TrackerBits-1:0] done_index;
  logic done_any;
  logic done_take;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_complete
    assign complete[t] = active_q[t] && (timed_out_q[t]
        || (waiting_q[t] == '0 && (!data_announced_q[t] || beats_q[t] == 2'b11)));
    assign expired[t] = active_q[t] && !complete[t] && !restart[t] && (cfg_i.timeout != '0)
        && (timer_q[t] >= cfg_i.timeout);
  end

  // A timeout record needs the error port, so it waits for a cycle in which no
  // stray answer or data is logged
  logic unexpected_answer;
  logic malformed_answer;
  logic unexpected_data;
  logic timeout_ready;

  assign unexpected_answer = answer_valid && !answer_expected;
  assign malformed_answer  = answer_take && answer_malformed;
  assign unexpected_data   = data_valid && !data_expected;

  // The slot to report, selected by the one-hot grant
  logic      done_timed_out;
  logic      done_odd;
  logic      done_dirty;
  core_vec_t done_kept;
  core_vec_t done_short;

  always_comb begin
    done_timed_out = 1'b0;
    done_odd = 1'b0;
    done_dirty = 1'b0;
    done_kept = '0;
    done_short = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (done_grant[t]) begin
        if (data_announced_q[t] && beats_q[t] != 2'b11) begin
          done_short |= core_vec_t'(1) << data_core_q[t];
        end
        done_timed_out |= timed_out_q[t];
        done_odd |= odd_q[t];
        done_dirty |= (beats_q[t] == 2'b11) && !waiting_q[t][data_core_q[t]];
        done_kept |= kept_q[t];
      end
    end
  end

  assign done_take = done_any && (timeout_ready || !done_timed_out);

  smn_rr_arb #(
      .N(TRACKERS)
  ) u_done_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_i        (complete),
      .advance_i    (done_take),
      .grant_o      (done_grant),
      .grant_index_o(done_index),
      .valid_o      (done_any)
  );

  logic        done_valid_q;
  snoop_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      done_valid_q <= done_take;
      if (done_take) begin
        done_q.tracker <= tracker_id_t'(done_index);
        done_q.dirty <= done_dirty;
        // A core whose data never came counts as having answered I
        done_q.kept <= done_kept & ~done_short;
        done_q.error <= done_timed_out || done_odd;
      end
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  // ---------------------------------------------------------------------
  // SNP output
  // ---------------------------------------------------------------------

  core_vec_t                               snp_grant_core;
  logic                                    snp_picked;
  logic       [TRACKERS-1:0]               snp_pick;
  logic       [NumCores-1:0][TRACKERS-1:0] snp_offer_pick;
  logic                                    snp_valid_q;
  slice_snp_t                              snp_q;

  typedef struct packed {
    snp_kind_e  kind;
    line_addr_t line;
  } snp_offer_t;

  snp_offer_t [   TRACKERS-1:0]                  snp_slot_offer;
  snp_offer_t                                    snp_offer;
  logic       [TrackerBits-1:0]                  snp_pick_index;
  logic       [   NumCores-1:0]                  snp_offer_valid;
  logic       [   NumCores-1:0][TrackerBits-1:0] snp_offer_index;
  snp_offer_t [   NumCores-1:0]                  snp_offer_payload;

  for (genvar t = 0; t < TRACKERS; t++) begin : g_offer
    assign snp_slot_offer[t] = '{kind: kind_q[t], line: line_q[t]};
  end

  // A slot that gives up is left out of the next pick at once
  smn_tracker_offer #(
      .ENTRIES(TRACKERS),
      .DESTS  (NumCores),
      .T      (snp_offer_t)
  ) u_snp_offer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .candidate_i      (send_q),
      .withdraw_i       (expired),
      .payload_i        (snp_slot_offer),
      .pending_o        (snp_pending_o),
      .grant_i          (snp_grant_i),
      .offer_valid_o    (snp_offer_valid),
      .offer_o          (snp_offer_pick),
      .offer_index_o    (snp_offer_index),
      .offer_payload_o  (snp_offer_payload),
      .granted_valid_o  (snp_picked),
      .granted_o        (snp_pick),
      .granted_index_o  (snp_pick_index),
      .granted_payload_o(snp_offer)
  );

  // The grant decoded once more, apart from the offer's copy, for the SNP
  // register and the slots
  for (genvar c = 0; c < NumCores; c++) begin : g_grant_core
    assign snp_grant_core[c] = snp_grant_i.valid
        && (snp_grant_i.agent == agent_id_t'(unsigned'(c)));
  end

  // Each core's next SNP is ready before the grant comes: its offer, or the
  // SNP held when it has none. The grant then picks one of them, and with no
  // grant the SNP stays.
  slice_snp_t [NumCores-1:0] snp_next;
  slice_snp_t                snp_d;

  for (genvar c = 0; c < NumCores; c++) begin : g_next
    always_comb begin
      snp_next[c] = snp_q;
      if (snp_offer_valid[c]) begin
        snp_next[c].core = core_id_t'(unsigned'(c));
        snp_next[c].snp.kind = snp_offer_payload[c].kind;
        snp_next[c].snp.line_addr = snp_offer_payload[c].line;
        snp_next[c].snp.slice = slice_id_t'(SLICE_INDEX);
        snp_next[c].snp.handle = '{snoop: 1'b1, tracker: tracker_id_t'(snp_offer_index[c])};
      end
    end
  end

  always_comb begin
    snp_d = (snp_grant_core == '0) ? snp_q : '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      snp_d |= snp_grant_core[c] ? snp_next[c] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_q <= 1'b0;
    end else begin
      snp_valid_q <= snp_picked;
    end
  end

  always_ff @(posedge clk_i) begin
    snp_q <= snp_d;
  end

  assign snp_valid_o = snp_valid_q;
  assign snp_o = snp_q;

  // ---------------------------------------------------------------------
  // Snoops taken at the core ports
  // ---------------------------------------------------------------------

  // The handshakes come from the far side of the router late in the cycle,
  // so we register them first. A restart therefore lands a cycle after the
  // handshake, and loads 1 rather than 0 to count that cycle. The last take
  // of a slot's other snoops lets its timer run in that same cycle, for the
  // same count.
  //
  // A take can never belong to an earlier snoop of the slot. A SnpInvalidate
  // or SnpShared slot closes only once every core has taken it, so none of
  // them is left in the router. A SnpStash that times out before it is taken
  // leaves its target owing the slot an answer, and the tracker is not given
  // out again until that answer is in, which is after the late take.
  taken_t    [NumCores-1:0] taken_q;
  core_vec_t [TRACKERS-1:0] taken_here;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      taken_q <= snp_taken_i;
    end
  end

  for (genvar t = 0; t < TRACKERS; t++) begin : g_restart
    for (genvar c = 0; c < NumCores; c++) begin : g_core
      assign taken_here[t][c] = taken_q[c].valid
          && (taken_q[c].tracker == tracker_id_t'(unsigned'(t)));
    end

    assign restart[t] = active_q[t] && !timed_out_q[t] && (kind_q[t] == SnpStash)
        && |(taken_here[t] & snooped_q[t]);
    assign held[t] = active_q[t] && (kind_q[t] != SnpStash)
        && ((untaken_q[t] & ~taken_here[t]) != '0);
    assign take_wait_o[t] = active_q[t] && (kind_q[t] != SnpStash) && (untaken_q[t] != '0);
  end

  // ---------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------

  for (genvar t = 0; t < TRACKERS; t++) begin : g_slot
    logic request_here;
    logic answer_here;
    logic data_here;
    logic done_here;

    assign request_here = request_take && (request_slot == TrackerBits'(unsigned'(t)));
    assign answer_here = answer_take && (answer_slot == TrackerBits'(unsigned'(t)));
    assign data_here = data_take && (data_slot == TrackerBits'(unsigned'(t)));
    assign done_here = done_take && done_grant[t];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        active_q[t] <= 1'b0;
        kind_q[t] <= SnpInvalidate;
        opcode_q[t] <= OpReadShared;
        line_q[t] <= '0;
        sink_q[t] <= SinkDrop;
        wb_id_q[t] <= '0;
        snooped_q[t] <= '0;
        waiting_q[t] <= '0;
        untaken_q[t] <= '0;
        kept_q[t] <= '0;
        data_announced_q[t] <= 1'b0;
        data_core_valid_q[t] <= 1'b0;
        data_core_q[t] <= '0;
        beats_q[t] <= '0;
        odd_q[t] <= 1'b0;
        timed_out_q[t] <= 1'b0;
        timer_q[t] <= '0;
      end else if (request_here) begin
        active_q[t] <= 1'b1;
        kind_q[t] <= request_i.kind;
        opcode_q[t] <= request_i.opcode;
        line_q[t] <= request_i.line_addr;
        sink_q[t] <= request_i.sink;
        wb_id_q[t] <= request_i.wb_id;
        snooped_q[t] <= request_i.cores;
        waiting_q[t] <= request_i.cores;
        untaken_q[t] <= request_i.cores;
        kept_q[t] <= '0;
        data_announced_q[t] <= 1'b0;
        data_core_valid_q[t] <= 1'b0;
        beats_q[t] <= '0;
        odd_q[t] <= 1'b0;
        timed_out_q[t] <= 1'b0;
        timer_q[t] <= '0;
      end else begin
        if (done_here) begin
          active_q[t] <= 1'b0;
        end
        // A core can only answer a snoop it has, so its answer also counts
        // as its take
        untaken_q[t] <= untaken_q[t] & ~taken_here[t];
        if (answer_here) begin
          waiting_q[t][answer_core] <= 1'b0;
          untaken_q[t][answer_core] <= 1'b0;
          if (answer_keeps) begin
            kept_q[t][answer_core] <= 1'b1;
          end
          if (answer_announces) begin
            data_announced_q[t] <= 1'b1;
            data_core_valid_q[t] <= 1'b1;
            data_core_q[t] <= answer_core;
          end
          if (answer_malformed) begin
            odd_q[t] <= 1'b1;
          end
        end
        if (data_here) begin
          beats_q[t][wdat_i.wdat.beat] <= 1'b1;
          data_core_valid_q[t] <= 1'b1;
          data_core_q[t] <= data_core;
        end
        if (expired[t]) begin
          timed_out_q[t] <= 1'b1;
        end
        timer_q[t] <= (active_q[t] && !complete[t]) ? timer_q[t] + 16'd1 : '0;
        if (held[t]) begin
          timer_q[t] <= '0;
        end
        if (restart[t]) begin
          timer_q[t] <= 16'd1;
        end
      end
    end

    // What a timeout leaves owed: the cores that were sent the snoop and had
    // not answered, and the beats of announced data. A snoop that never left
    // the slice is owed nothing, or its tracker would wait for it until reset.
    // A late answer may announce data of its own.
    logic            late_answer_here;
    logic            late_data_here;
    core_vec_t       unsent;
    core_vec_t       offered;
    core_vec_t       late_clear;
    core_vec_t       owed_kept;
    core_vec_t       new_owed;
    core_vec_t       owed_if_sent;
    logic      [1:0] new_beats;
    core_id_t        new_core;

    for (genvar c = 0; c < NumCores; c++) begin : g_unsent
      assign unsent[c]  = send_q[c][t];
      assign offered[c] = snp_offer_pick[c][t];
    end

    assign late_answer_here = answer_late && (answer_slot == TrackerBits'(unsigned'(t)));
    assign late_data_here = data_late && (data_slot == TrackerBits'(unsigned'(t)));
    assign late_clear = late_answer_here ? core_vec_t'(1) << answer_core : '0;

    // Owed as if no SNP of the slot were granted, and what a grant of the
    // offered SNP adds, because a snoop granted as its slot expires is sent
    assign owed_kept = owed_answer_q[t] & ~late_clear;
    assign new_owed = expired[t]
        ? (waiting_q[t] & ~unsent & ~(answer_here ? core_vec_t'(1) << answer_core : '0)) : '0;
    assign owed_if_sent = expired[t]
        ? (waiting_q[t] & unsent & offered & ~(answer_here ? core_vec_t'(1) << answer_core : '0))
        : '0;
    assign new_beats = (expired[t] && (data_announced_q[t] || (answer_here && answer_announces)))
        ? ~(beats_q[t] | (data_here ? 2'(1) << wdat_i.wdat.beat : 2'b00)) : 2'b00;
    assign new_core = (answer_here && answer_announces) ? answer_core : data_core_q[t];

    // A slot can time out twice in one tracker's life, for the tracker's own
    // snoops and then for its SnpStash, so a timeout adds to the debts the
    // first one left rather than replacing them.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_answer_q[t] <= '0;
        owed_beats_q[t]  <= '0;
        owed_core_q[t]   <= '0;
      end else begin
        owed_answer_q[t] <= owed_kept | new_owed | (owed_if_sent & snp_grant_core);
        if (late_answer_here && answer_announces) begin
          owed_beats_q[t] <= 2'b11;
          owed_core_q[t]  <= answer_core;
        end
        if (late_data_here) begin
          owed_beats_q[t][wdat_i.wdat.beat] <= 1'b0;
        end
        if (new_beats != '0) begin
          owed_beats_q[t] <= new_beats;
          owed_core_q[t]  <= new_core;
        end
      end
    end

    // Only one core's data can be owed at a time. A SnpStash announces none,
    // so its timeout never meets the data debt of the tracker's own snoops.
    `SMN_ASSERT(
        OneDataDebt,
        new_beats != '0 |-> owed_beats_q[t] == '0 && !(late_answer_here && answer_announces))

    assign owed_cores_o[t] = owed_answer_q[t]
        | ((owed_beats_q[t] != '0) ? core_vec_t'(1) << owed_core_q[t] : '0);
  end

  // Snoops to send: set by a request, cleared when sent or when the slot
  // gives up. The grant only clears the core's offered slot last.
  logic [NumCores-1:0][TRACKERS-1:0] send_kept;
  logic [NumCores-1:0][TRACKERS-1:0] send_on_grant;

  always_comb begin
    for (int unsigned c = 0; c < NumCores; c++) begin
      for (int unsigned t = 0; t < TRACKERS; t++) begin
        if (request_take && request_slot == TrackerBits'(t)) begin
          send_kept[c][t] = request_i.cores[c];
          send_on_grant[c][t] = request_i.cores[c];
        end else begin
          send_kept[c][t] = send_q[c][t] && !expired[t];
          send_on_grant[c][t] = send_q[c][t] && !expired[t] && !snp_offer_pick[c][t];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCores; c++) begin
        send_q[c] <= snp_grant_core[c] ? send_on_grant[c] : send_kept[c];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Error records
  // ---------------------------------------------------------------------

  // A timeout record takes two stages. The done grant is found late in the
  // cycle by reducing every slot's waiting vector, so we register only the
  // one-hot slot and read the record from the slot a cycle later. The slot is
  // idle by then and its registers are written no sooner than the end of that
  // cycle, so they still hold the timed-out snoop. The silent core is picked
  // from the second register.
  logic                      timeout_slot_valid_q;
  logic       [TRACKERS-1:0] timeout_slot_q;
  logic                      timeout_valid_q;
  core_vec_t                 timeout_silent_q;
  opcode_e                   timeout_opcode_q;
  line_addr_t                timeout_line_q;
  logic                      record_ready;
  core_id_t                  timeout_core;
  core_vec_t                 slot_silent;
  logic       [ OpcodeW-1:0] slot_opcode_bits;
  line_addr_t                slot_line;

  assign timeout_ready = !timeout_slot_valid_q && (!timeout_valid_q || record_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_slot_valid_q <= 1'b0;
      timeout_slot_q <= '0;
    end else begin
      timeout_slot_valid_q <= done_take && done_timed_out;
      if (done_take && done_timed_out) begin
        timeout_slot_q <= done_grant;
      end
    end
  end

  // Timed-out slot
  always_comb begin
    slot_silent = '0;
    slot_opcode_bits = '0;
    slot_line = '0;
    for (int unsigned t = 0; t < TRACKERS; t++) begin
      if (timeout_slot_q[t]) begin
        slot_silent |= waiting_q[t];
        if (data_announced_q[t] && beats_q[t] != 2'b11) begin
          slot_silent |= core_vec_t'(1) << data_core_q[t];
        end
        slot_opcode_bits |= OpcodeW'(opcode_q[t]);
        slot_line |= line_q[t];
      end
    end
  end

  // The slot stage only loads while this one is empty or draining
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timeout_valid_q <= 1'b0;
    end else if (timeout_slot_valid_q) begin
      timeout_valid_q <= 1'b1;
    end else if (record_ready) begin
      timeout_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (timeout_slot_valid_q) begin
      timeout_silent_q <= slot_silent;
      timeout_opcode_q <= opcode_e'(slot_opcode_bits);
      timeout_line_q   <= slot_line;
    end
  end

  // The lowest core that never answered or never sent the data it announced
  always_comb begin
    timeout_core = '0;
    for (int c = NumCores - 1; c >= 0; c--) begin
      if (timeout_silent_q[c]) begin
        timeout_core = core_id_t'(c);
      end
    end
  end

  error_event_t answer_record;
  error_event_t data_record;
  error_event_t timeout_record;

  always_comb begin
    answer_record = '0;
    answer_record.valid = unexpected_answer || malformed_answer;
    answer_record.kind = EvProtocol;
    answer_record.agent = agent_id_t'(answer_core);
    answer_record.line_addr = malformed_answer ? line_at[answer_slot] : '0;
    data_record = '0;
    data_record.valid = unexpected_data;
    data_record.kind = EvProtocol;
    data_record.agent = wdat_i.agent;
    timeout_record = '0;
    timeout_record.valid = timeout_valid_q;
    timeout_record.kind = EvTimeout;
    timeout_record.agent = agent_id_t'(timeout_core);
    timeout_record.opcode = timeout_opcode_q;
    timeout_record.line_addr = timeout_line_q;
  end

  smn_error_record u_error_record (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .first_i      (answer_record),
      .second_i     (data_record),
      .other_valid_i(timeout_record.valid),
      .other_i      (timeout_record),
      .other_ready_o(record_ready),
      .event_o      (error_event_o)
  );

  // Only the timeout is read from the configuration
  logic unused_inputs;
  assign unused_inputs = ^{cfg_i};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

`ifndef SYNTHESIS
  logic       [TRACKERS-1:0] send_any;
  slice_snp_t                snp_granted;

  always_comb begin
    snp_granted.core = snp_grant_i.agent[CoreW-1:0];
    snp_granted.snp = '{
        kind: snp_offer.kind,
        line_addr: snp_offer.line,
        slice: slice_id_t'(SLICE_INDEX),
        handle: '{snoop: 1'b1, tracker: tracker_id_t'(snp_pick_index)}
    };
  end

  always_comb begin
    send_any = '0;
    for (int unsigned c = 0; c < NumCores; c++) begin
      send_any |= send_q[c];
    end
  end
`endif

  `SMN_ASSERT(RequestInRange, request_valid_i |-> 32'(request_i.tracker) < TRACKERS)
  `SMN_ASSERT(RequestHasCores, request_valid_i |-> request_i.cores != '0)
  `SMN_ASSERT(RequestHeld, request_valid_i && !request_ready_o |=> request_valid_i && $stable
                           (request_i))
  // A slot that gives up between the pending bit and the grant leaves the
  // pick empty; nothing is sent and the router takes its place back
  `SMN_ASSERT(SnpGrantPending, snp_grant_i.valid |-> |snp_pick || $past(|expired))
  `SMN_ASSERT(SnpNextIsGranted, snp_picked |-> snp_d == snp_granted)
  `SMN_ASSERT(SendOnlyActive, (send_any & ~active_q) == '0)
  `SMN_ASSERT(DoneWhenActive, done_take |-> active_at[done_index])
  `SMN_ASSERT(OneSinkAtOnce, !(linebuf_write_valid_o && wb_data_valid_o))
  `SMN_ASSERT_KNOWN(RequestValidKnown, request_valid_i)
  `SMN_ASSERT_KNOWN(SrspValidKnown, srsp_valid_i)
  `SMN_ASSERT_KNOWN(WdatValidKnown, wdat_valid_i)
  `SMN_ASSERT_VALID_KNOWN(RequestKnown, request_valid_i, request_i)
  `SMN_ASSERT_VALID_KNOWN(SnpKnown, snp_valid_o, snp_o)
  `SMN_ASSERT_VALID_KNOWN(DoneKnown, done_valid_o, done_o)
  `SMN_ASSERT(TimeoutRecordSent, done_take && done_timed_out |-> timeout_ready)
  `SMN_ASSERT(TimeoutSlotIdle, timeout_slot_valid_q |-> (timeout_slot_q & active_q) == '0)
  `SMN_ASSERT(TimeoutSlotOne, timeout_slot_valid_q |-> $onehot(timeout_slot_q))
  `SMN_ASSERT(TimeoutStageFree, timeout_slot_valid_q |-> !timeout_valid_q)
  `SMN_ASSERT(ShortOnlyOnTimeout, done_take && done_short != '0 |-> done_timed_out)
  `SMN_COVER(MalformedAnswer, malformed_answer)
  `SMN_COVER(LateAnswer, answer_late)
  `SMN_COVER(LateData, data_late)
  `SMN_COVER(LateStashAccept, late_accept_valid_o)
  `SMN_COVER(StashTakenRestart, |restart)
  `SMN_COVER(ExpiredUnsent, |(expired & send_any))
  `SMN_ASSERT(RestartOnlyStash, (restart & ~active_q) == '0)
  `SMN_COVER(LastSnoopTaken, |(take_wait_o & ~held))

  // A take reported for a slot is for a snoop it sent and has not seen taken,
  // or for a SnpStash whose slot timed out before the target took it
  for (genvar t = 0; t < TRACKERS; t++) begin : g_take_check
    `SMN_ASSERT(TakeOfSentSnoop,
                (taken_here[t] & ~((active_q[t] ? untaken_q[t] : '0) | owed_answer_q[t])) == '0)
    `SMN_ASSERT(NoTimeoutUntaken, expired[t] |-> kind_q[t] == SnpStash || untaken_q[t] == '0)
  end
  `SMN_ASSERT(LateAcceptInRange, late_accept_valid_o |-> 32'(late_accept_tracker_o) < TRACKERS)

endmodule
