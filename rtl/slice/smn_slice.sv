// One cache slice. Requests enter the arbiter, run through the tag pipe, and
// the trackers carry out what the lookup decided: snoops through the snoop
// engine, data through the array controller, memory traffic through the
// writeback buffer and AXI master. Every unit's error events merge into one
// stream toward the monitor.

`include "smn_assert.svh"

module smn_slice
  import smn_pkg::*;
  import smn_slice_pkg::*;
  import smn_reg_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48,
    parameter int unsigned SLICE_INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // From the router, and per agent the requests we can take now
    input  logic                                        req_valid_i,
    input  slice_req_t                                  req_i,
    output logic                                        req_ready_o,
    output logic        [NumAgents-1:0][AllowanceW-1:0] req_allowance_o,
    input  logic                                        wdat_valid_i,
    input  slice_wdat_t                                 wdat_i,
    output logic                                        wdat_ready_o,
    input  logic                                        srsp_valid_i,
    input  slice_srsp_t                                 srsp_i,
    output logic                                        srsp_ready_o,

    // To the router: pending per destination, grant, then the message
    output agent_vec_t  rdat_pending_o,
    input  grant_t      rdat_grant_i,
    output logic        rdat_valid_o,
    output slice_rdat_t rdat_o,
    output agent_vec_t  rsp_pending_o,
    input  grant_t      rsp_grant_i,
    output logic        rsp_valid_o,
    output slice_rsp_t  rsp_o,
    output core_vec_t   snp_pending_o,
    input  grant_t      snp_grant_i,
    output logic        snp_valid_o,
    output slice_snp_t  snp_o,

    // Handshakes at the agent ports of messages that ask for an answer
    input taken_t      [ NumCores-1:0] snp_taken_i,
    input taken_t      [NumAgents-1:0] rsp_taken_i,
    input rdat_taken_t [NumAgents-1:0] rdat_taken_i,

    // AXI4 master
    output logic    m_axi_awvalid_o,
    input  logic    m_axi_awready_i,
    output axi_ax_t m_axi_aw_o,
    output logic    m_axi_wvalid_o,
    input  logic    m_axi_wready_i,
    output axi_w_t  m_axi_w_o,
    input  logic    m_axi_bvalid_i,
    output logic    m_axi_bready_o,
    input  axi_b_t  m_axi_b_i,
    output logic    m_axi_arvalid_o,
    input  logic    m_axi_arready_i,
    output axi_ax_t m_axi_ar_o,
    input  logic    m_axi_rvalid_i,
    output logic    m_axi_rready_o,
    input  axi_r_t  m_axi_r_i,

    // Monitor
    input  slice_cfg_t    cfg_i,
    input  slice_inject_t inject_i,
    input  logic          maint_valid_i,
    input  maint_req_t    maint_i,
    output logic          maint_ready_o,
    output maint_done_t   maint_done_o,
    output victim_event_t victim_event_o,
    output error_event_t  error_event_o,
    output logic          init_done_o
);


  // Arbiter and lock table
  logic pass_valid;
  pass_t pass;
  logic tag_init_done;
  logic tag_init_done_next;
  logic alloc_valid;
  tracker_alloc_t alloc;
  logic [TRACKERS-1:0] tracker_free;
  logic retire_valid;
  agent_id_t retire_agent;
  tracker_id_t retire_tracker;
  logic pass_request_valid, pass_request_ready;
  pass_t pass_request;
  logic query_valid;
  lock_query_t query;
  lock_answer_t answer;
  lookup_result_t lock_result, result;
  logic replay;
  logic [TRACKERS-1:0] wake;
  logic release_valid;
  lock_release_t release_request;

  // Tag pipe side
  logic hit_read_valid;
  data_read_t hit_read;
  logic wb_free;
  wb_id_t wb_alloc_id;
  logic wb_alloc_valid;
  wb_alloc_t wb_alloc;

  // Tracker side
  logic snoop_request_valid, snoop_request_ready;
  snoop_request_t snoop_request;
  logic snoop_done_valid;
  snoop_done_t snoop_done;
  logic data_write_valid, data_write_ready;
  data_write_t data_write;
  logic data_write_done_valid;
  tracker_id_t data_write_done_tracker;
  logic tracker_read_valid;
  data_read_t tracker_read;
  logic [1:0] data_read_ready;
  logic mem_read_valid, mem_read_ready;
  mem_read_t mem_read;
  logic mem_read_done_valid;
  mem_read_done_t mem_read_done;
  logic [2:0] linebuf_write_valid, linebuf_write_ready;
  linebuf_write_t [2:0] linebuf_write;
  logic wb_commit_valid, wb_commit_drop;
  wb_id_t wb_commit_id;
  logic wb_done_valid;
  wb_done_t wb_done;
  logic wb_release_valid;
  wb_id_t wb_release_id;
  logic [1:0] wb_data_valid;
  wb_data_t [1:0] wb_data;
  logic wb_data_ready;
  logic wb_claim_valid;
  wb_id_t wb_claim_id;
  localparam int unsigned AgentLines = 8;
  logic [NumAgents-1:0][$clog2(AgentLines+1)-1:0] rdat_agent_room;
  logic atomic_operand_valid;
  logic array_write_valid, array_write_ready;
  data_write_t        array_write;
  logic        [63:0] array_write_old_value;

  // Configuration edge register. The monitor drives cfg_i from across the
  // die, so every unit but the tag pipe reads this copy. The victim
  // selector registers its own fields straight from cfg_i, and that flop is
  // already the one stage that ConfigDelay leaves for the slice.
  localparam slice_cfg_t CfgReset = '{
      mode: ModeDrrip,
      masks_on: 1'b0,
      way_mask: {NumClasses{WayMaskReset}},
      quota: {NumClasses{QuotaReset}},
      lfsr_seed: LfsrSeedReset,
      lfsr_load: 1'b0,
      agent_tracker_limit: TrackerLimitReset,
      timeout: TimeoutReset,
      scrub_enable: 1'b0,
      scrub_interval: 16'h00FF
  };

  slice_cfg_t cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= CfgReset;
    end else begin
      cfg_q <= cfg_i;
    end
  end

  // Injection edge register. The mask of an injection is decoded behind it,
  // so an injection arms a cycle after the monitor sends it.
  slice_inject_t inject_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inject_q <= '0;
    end else begin
      inject_q <= inject_i;
    end
  end

  // Inbound WDAT and SRSP are registered at the slice's edge before any
  // decode, because the router drives them late in the cycle across the
  // whole die. Both are always taken, so no skid buffer is needed. The
  // message registers load every cycle and the registered valids qualify
  // them, so the ports' valids enable no register.
  logic               wdat_valid_q;
  slice_wdat_t        wdat_q;
  logic               srsp_valid_q;
  slice_srsp_t        srsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdat_valid_q <= 1'b0;
      srsp_valid_q <= 1'b0;
    end else begin
      wdat_valid_q <= wdat_valid_i;
      srsp_valid_q <= srsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wdat_q <= wdat_i;
    srsp_q <= srsp_i;
  end

  // RSP and RDAT handshakes come from the agent ports across the router, so
  // they are registered before any logic. The snoop engine registers its
  // own.
  taken_t      [NumAgents-1:0] rsp_taken_q;
  rdat_taken_t [NumAgents-1:0] rdat_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_taken_q  <= '0;
      rdat_taken_q <= '0;
    end else begin
      rsp_taken_q  <= rsp_taken_i;
      rdat_taken_q <= rdat_taken_i;
    end
  end

  // Inbound split: the request's own data and acknowledgements go to the
  // trackers, snoop answers and snoop data to the snoop engine
  logic wdat_to_tracker, wdat_to_snoop;
  logic srsp_to_tracker, srsp_to_snoop;

  assign wdat_ready_o = 1'b1;
  assign srsp_ready_o = 1'b1;
  assign wdat_to_tracker = wdat_valid_q && !wdat_q.wdat.handle.snoop;
  assign wdat_to_snoop = wdat_valid_q && wdat_q.wdat.handle.snoop;
  assign srsp_to_snoop = srsp_valid_q && (srsp_q.srsp.kind != SrspCompAck);
  assign srsp_to_tracker = srsp_valid_q && (srsp_q.srsp.kind == SrspCompAck);

  // Clean operations take writeback entries from the tracker when the tag
  // pipe does not take one. Their tracker holds the line until B, so these
  // entries lock nothing and their release is kept from the lock table.
  logic wb_request_valid, wb_request_ready;
  wb_request_t wb_request;
  logic wb_entry_valid;
  wb_alloc_t wb_entry;
  logic wb_unlock_valid;
  core_vec_t [TRACKERS-1:0] snoop_owed_cores;
  logic [TRACKERS-1:0] snoop_take_wait;
  logic late_accept_valid;
  tracker_id_t late_accept_tracker;
  logic rdat_queued_valid;
  rdat_header_t rdat_queued;
  logic wdat_take, wdat_operand;

  assign wb_request_ready = wb_free && !wb_alloc_valid;
  assign wb_entry_valid = wb_alloc_valid || (wb_request_valid && wb_request_ready);
  assign wb_entry = wb_alloc_valid ? wb_alloc : '{
          wb_id: wb_alloc_id,
          line_addr: wb_request.line_addr,
          notify: 1'b1,
          tracker: wb_request.tracker
      };
  assign wb_unlock_valid = wb_release_valid && !(wb_done_valid && wb_done.notify);

  // Victim events
  victim_event_t victim_event;

  // Error events
  localparam int unsigned EventSources = 6;
  error_event_t [EventSources-1:0] unit_events;
  logic events_lost;

  // Background scrub, one way a step, its passes taken like flush steps
  logic scrub_valid;
  maint_req_t scrub_step;
  logic scrub_taken;

  smn_scrub_walk #(
      .SETS(SETS)
  ) u_scrub_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .enable_i    (cfg_q.scrub_enable),
      .interval_i  (cfg_q.scrub_interval),
      .step_valid_o(scrub_valid),
      .step_o      (scrub_step),
      .step_taken_i(scrub_taken)
  );

  smn_slice_arb #(
      .NUM_SLICES (NUM_SLICES),
      .SETS       (SETS),
      .TRACKERS   (TRACKERS),
      .AGENT_LINES(AgentLines)
  ) u_arb (
      .clk_i                   (clk_i),
      .rst_ni                  (rst_ni),
      .init_done_i             (tag_init_done),
      .init_done_next_i        (tag_init_done_next),
      .cfg_i                   (cfg_q),
      .req_valid_i             (req_valid_i),
      .req_i                   (req_i),
      .req_ready_o             (req_ready_o),
      .req_allowance_o         (req_allowance_o),
      .pass_request_valid_i    (pass_request_valid),
      .pass_request_i          (pass_request),
      .pass_request_ready_o    (pass_request_ready),
      .maint_valid_i           (maint_valid_i),
      .maint_i                 (maint_i),
      .maint_ready_o           (maint_ready_o),
      .scrub_valid_i           (scrub_valid),
      .scrub_i                 (scrub_step),
      .scrub_taken_o           (scrub_taken),
      .rdat_room_i             (rdat_agent_room),
      .hit_read_ready_i        (data_read_ready[0]),
      .tracker_free_i          (tracker_free),
      .tracker_retire_valid_i  (retire_valid),
      .tracker_retire_tracker_i(retire_tracker),
      .tracker_retire_agent_i  (retire_agent),
      .alloc_valid_o           (alloc_valid),
      .alloc_o                 (alloc),
      .pass_valid_o            (pass_valid),
      .pass_o                  (pass)
  );

  smn_lock_table #(
      .SETS    (SETS),
      .TRACKERS(TRACKERS)
  ) u_lock_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .query_valid_i     (query_valid),
      .query_i           (query),
      .answer_o          (answer),
      .result_i          (lock_result),
      .replay_o          (replay),
      .wb_lock_valid_i   (wb_alloc_valid),
      .wb_lock_id_i      (wb_alloc.wb_id),
      .wb_lock_line_i    (wb_alloc.line_addr),
      .release_valid_i   (release_valid),
      .release_i         (release_request),
      .wb_release_valid_i(wb_unlock_valid),
      .wb_release_id_i   (wb_release_id),
      .wake_o            (wake)
  );

  smn_tag_pipe #(
      .NUM_SLICES (NUM_SLICES),
      .SETS       (SETS),
      .TRACKERS   (TRACKERS),
      .SLICE_INDEX(SLICE_INDEX)
  ) u_tag_pipe (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .cfg_i            (cfg_i),
      .inject_i         (inject_q),
      .init_done_o      (tag_init_done),
      .init_done_next_o (tag_init_done_next),
      .pass_valid_i     (pass_valid),
      .pass_i           (pass),
      .query_valid_o    (query_valid),
      .query_o          (query),
      .answer_i         (answer),
      .data_read_valid_o(hit_read_valid),
      .data_read_o      (hit_read),
      .lock_result_o    (lock_result),
      .replay_i         (replay),
      .result_o         (result),
      .wb_free_i        (wb_free),
      .wb_alloc_id_i    (wb_alloc_id),
      .wb_alloc_valid_o (wb_alloc_valid),
      .wb_alloc_o       (wb_alloc),
      .victim_event_o   (victim_event),
      .error_event_o    (unit_events[0])
  );

  smn_tracker #(
      .TRACKERS   (TRACKERS),
      .SLICE_INDEX(SLICE_INDEX)
  ) u_tracker (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .cfg_i                    (cfg_q),
      .alloc_valid_i            (alloc_valid),
      .alloc_i                  (alloc),
      .free_o                   (tracker_free),
      .retire_valid_o           (retire_valid),
      .retire_agent_o           (retire_agent),
      .retire_tracker_o         (retire_tracker),
      .maint_done_o             (maint_done_o),
      .result_i                 (result),
      .wake_i                   (wake),
      .pass_request_valid_o     (pass_request_valid),
      .pass_request_o           (pass_request),
      .pass_request_ready_i     (pass_request_ready),
      .release_valid_o          (release_valid),
      .release_o                (release_request),
      .snoop_request_valid_o    (snoop_request_valid),
      .snoop_request_o          (snoop_request),
      .snoop_request_ready_i    (snoop_request_ready),
      .snoop_done_valid_i       (snoop_done_valid),
      .snoop_done_i             (snoop_done),
      .data_write_valid_o       (data_write_valid),
      .data_write_o             (data_write),
      .data_write_ready_i       (data_write_ready),
      .data_write_done_valid_i  (data_write_done_valid),
      .data_write_done_tracker_i(data_write_done_tracker),
      .data_read_valid_o        (tracker_read_valid),
      .data_read_o              (tracker_read),
      .data_read_ready_i        (data_read_ready[1]),
      .mem_read_valid_o         (mem_read_valid),
      .mem_read_o               (mem_read),
      .mem_read_ready_i         (mem_read_ready),
      .mem_read_done_valid_i    (mem_read_done_valid),
      .mem_read_done_i          (mem_read_done),
      .linebuf_write_valid_i    (linebuf_write_valid),
      .linebuf_write_i          (linebuf_write),
      .linebuf_write_ready_o    (linebuf_write_ready),
      .wdat_valid_i             (wdat_to_tracker),
      .wdat_i                   (wdat_q),
      .wdat_take_o              (wdat_take),
      .wdat_operand_o           (wdat_operand),
      .srsp_valid_i             (srsp_to_tracker),
      .srsp_i                   (srsp_q),
      .rsp_taken_i              (rsp_taken_q),
      .rdat_taken_i             (rdat_taken_q),
      .snoop_take_wait_i        (snoop_take_wait),
      .snoop_owed_cores_i       (snoop_owed_cores),
      .late_accept_valid_i      (late_accept_valid),
      .late_accept_tracker_i    (late_accept_tracker),
      .data_queued_valid_i      (rdat_queued_valid),
      .data_queued_i            (rdat_queued),
      .rsp_pending_o            (rsp_pending_o),
      .rsp_grant_i              (rsp_grant_i),
      .rsp_valid_o              (rsp_valid_o),
      .rsp_o                    (rsp_o),
      .wb_commit_valid_o        (wb_commit_valid),
      .wb_commit_id_o           (wb_commit_id),
      .wb_commit_drop_o         (wb_commit_drop),
      .wb_done_valid_i          (wb_done_valid),
      .wb_done_i                (wb_done),
      .wb_request_valid_o       (wb_request_valid),
      .wb_request_o             (wb_request),
      .wb_request_ready_i       (wb_request_ready),
      .wb_request_id_i          (wb_alloc_id),
      .error_event_o            (unit_events[1])
  );

  smn_snoop_engine #(
      .TRACKERS   (TRACKERS),
      .SLICE_INDEX(SLICE_INDEX)
  ) u_snoop_engine (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg_q),
      .request_valid_i      (snoop_request_valid),
      .request_i            (snoop_request),
      .request_ready_o      (snoop_request_ready),
      .done_valid_o         (snoop_done_valid),
      .done_o               (snoop_done),
      .snp_pending_o        (snp_pending_o),
      .snp_grant_i          (snp_grant_i),
      .snp_valid_o          (snp_valid_o),
      .snp_o                (snp_o),
      .srsp_valid_i         (srsp_to_snoop),
      .srsp_i               (srsp_q),
      .wdat_valid_i         (wdat_to_snoop),
      .wdat_i               (wdat_q),
      .snp_taken_i          (snp_taken_i),
      .take_wait_o          (snoop_take_wait),
      .linebuf_write_valid_o(linebuf_write_valid[0]),
      .linebuf_write_o      (linebuf_write[0]),
      .wb_data_valid_o      (wb_data_valid[1]),
      .wb_data_o            (wb_data[1]),
      .owed_cores_o         (snoop_owed_cores),
      .late_accept_valid_o  (late_accept_valid),
      .late_accept_tracker_o(late_accept_tracker),
      .error_event_o        (unit_events[2])
  );

  // Operands of atomics are kept from every beat 0 of request write data
  assign atomic_operand_valid = wdat_take && wdat_operand;

  smn_atomic #(
      .TRACKERS(TRACKERS)
  ) u_atomic (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .operand_valid_i  (atomic_operand_valid),
      .operand_tracker_i(wdat_q.wdat.handle.tracker),
      .operand_i        (wdat_q.wdat.data[127:0]),
      .write_valid_i    (data_write_valid),
      .write_i          (data_write),
      .write_ready_o    (data_write_ready),
      .write_valid_o    (array_write_valid),
      .write_o          (array_write),
      .old_value_o      (array_write_old_value),
      .write_ready_i    (array_write_ready)
  );

  smn_data_ctrl #(
      .SETS       (SETS),
      .TRACKERS   (TRACKERS),
      .SLICE_INDEX(SLICE_INDEX),
      .AGENT_LINES(AgentLines)
  ) u_data_ctrl (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .read_valid_i         ({tracker_read_valid, hit_read_valid}),
      .read_i               ({tracker_read, hit_read}),
      .read_ready_o         (data_read_ready),
      .write_valid_i        (array_write_valid),
      .write_i              (array_write),
      .write_old_value_i    (array_write_old_value),
      .write_ready_o        (array_write_ready),
      .alloc_valid_i        (alloc_valid),
      .alloc_i              (alloc),
      .release_valid_i      (release_valid),
      .release_i            (release_request),
      .write_done_valid_o   (data_write_done_valid),
      .write_done_tracker_o (data_write_done_tracker),
      .rdat_pending_o       (rdat_pending_o),
      .rdat_grant_i         (rdat_grant_i),
      .rdat_valid_o         (rdat_valid_o),
      .rdat_o               (rdat_o),
      .rdat_queued_valid_o  (rdat_queued_valid),
      .rdat_queued_o        (rdat_queued),
      .linebuf_write_valid_o(linebuf_write_valid[1]),
      .linebuf_write_o      (linebuf_write[1]),
      .linebuf_write_ready_i(linebuf_write_ready[1]),
      .wb_data_valid_o      (wb_data_valid[0]),
      .wb_data_o            (wb_data[0]),
      .wb_data_ready_i      (wb_data_ready),
      .wb_claim_valid_o     (wb_claim_valid),
      .wb_claim_id_o        (wb_claim_id),
      .rdat_agent_room_o    (rdat_agent_room),
      .inject_i             (inject_q),
      .error_event_o        (unit_events[3])
  );

  smn_wb_axi #(
      .TRACKERS(TRACKERS)
  ) u_wb_axi (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .free_o               (wb_free),
      .alloc_id_o           (wb_alloc_id),
      .alloc_valid_i        (wb_entry_valid),
      .alloc_i              (wb_entry),
      .wb_data_valid_i      (wb_data_valid),
      .wb_data_i            (wb_data),
      .wb_data_ready_o      (wb_data_ready),
      .wb_commit_valid_i    (wb_commit_valid),
      .wb_commit_id_i       (wb_commit_id),
      .wb_drop_i            (wb_commit_drop),
      .wb_claim_valid_i     (wb_claim_valid),
      .wb_claim_id_i        (wb_claim_id),
      .wb_done_valid_o      (wb_done_valid),
      .wb_done_o            (wb_done),
      .wb_release_valid_o   (wb_release_valid),
      .wb_release_id_o      (wb_release_id),
      .mem_read_valid_i     (mem_read_valid),
      .mem_read_i           (mem_read),
      .mem_read_ready_o     (mem_read_ready),
      .linebuf_write_valid_o(linebuf_write_valid[2]),
      .linebuf_write_o      (linebuf_write[2]),
      .linebuf_write_ready_i(linebuf_write_ready[2]),
      .mem_read_done_valid_o(mem_read_done_valid),
      .mem_read_done_o      (mem_read_done),
      .m_axi_awvalid_o      (m_axi_awvalid_o),
      .m_axi_awready_i      (m_axi_awready_i),
      .m_axi_aw_o           (m_axi_aw_o),
      .m_axi_wvalid_o       (m_axi_wvalid_o),
      .m_axi_wready_i       (m_axi_wready_i),
      .m_axi_w_o            (m_axi_w_o),
      .m_axi_bvalid_i       (m_axi_bvalid_i),
      .m_axi_bready_o       (m_axi_bready_o),
      .m_axi_b_i            (m_axi_b_i),
      .m_axi_arvalid_o      (m_axi_arvalid_o),
      .m_axi_arready_i      (m_axi_arready_i),
      .m_axi_ar_o           (m_axi_ar_o),
      .m_axi_rvalid_i       (m_axi_rvalid_i),
      .m_axi_rready_o       (m_axi_rready_o),
      .m_axi_r_i            (m_axi_r_i),
      .error_event_o        (unit_events[4]),
      .write_error_event_o  (unit_events[5])
  );

  smn_event_merge #(
      .SOURCES(EventSources)
  ) u_event_merge (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .event_i(unit_events),
      .event_o(error_event_o),
      .lost_o (events_lost)
  );

  // Victim events leave the slice from a flop, because the monitor sits
  // across the die from most slices
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_event_o <= '0;
    end else begin
      victim_event_o <= victim_event;
    end
  end

  // The port has a flop of its own, because the flag fans out to every unit
  (* keep = "true" *) logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= tag_init_done_next;
    end
  end

  assign init_done_o = init_done_q;

  `SMN_ASSERT_INIT(SupportedSlices, NUM_SLICES == 4 || NUM_SLICES == 16)
  `SMN_ASSERT(PassOnlyAfterInit, pass_valid |-> tag_init_done)
  `SMN_ASSERT(InitDoneCopy, init_done_q == tag_init_done)
  `SMN_ASSERT(SnoopDataTaken, linebuf_write_valid[0] |-> linebuf_write_ready[0])
  `SMN_COVER(ErrorEventsLost, events_lost)

endmodule
