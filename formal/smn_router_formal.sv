// Proof harness of smn_router: two cores and the I/O port on two slices, free traffic both ways

// The agents send REQ, WDAT and SRSP on the credits they hold and take RDAT, RSP and SNP with a
// free ready. The slices take inbound messages with a free ready and allowance, raise free
// pending bits toward the agents, and send each granted RSP or SNP in the cycle after its grant.
// An RDAT grant is registered first, so its line leaves as two beats back to back from the
// second cycle after the grant.
module smn_router_formal
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned NUM_AGENTS = 3,
    localparam int unsigned Cores = NUM_AGENTS - 1
) (
    input logic                                                               clk_i,
    input logic                                                               rst_ni,
    input logic                                                               init_done_i,
    input logic      [        NUM_AGENTS-1:0]                                 req_valid_i,
    input logic      [        NUM_AGENTS-1:0][           1:0]                 req_line_i,
    input logic      [        NUM_AGENTS-1:0][           1:0]                 req_txn_i,
    input logic      [        NUM_AGENTS-1:0]                                 wdat_valid_i,
    input slice_id_t [        NUM_AGENTS-1:0]                                 wdat_slice_i,
    input logic      [             Cores-1:0]                                 srsp_valid_i,
    input slice_id_t [             Cores-1:0]                                 srsp_slice_i,
    input logic      [        NUM_SLICES-1:0]                                 slice_req_ready_i,
    input logic      [        NUM_SLICES-1:0][NUM_AGENTS-1:0][AllowanceW-1:0] slice_req_allowance_i,
    input logic      [        NUM_SLICES-1:0]                                 slice_wdat_ready_i,
    input logic      [        NUM_SLICES-1:0]                                 slice_srsp_ready_i,
    input logic      [        NUM_SLICES-1:0][NUM_AGENTS-1:0]                 rdat_pending_i,
    input logic      [        NUM_SLICES-1:0][NUM_AGENTS-1:0]                 rsp_pending_i,
    input logic      [        NUM_SLICES-1:0][     Cores-1:0]                 snp_pending_i,
    input logic      [        NUM_AGENTS-1:0]                                 rdat_ready_i,
    input logic      [        NUM_AGENTS-1:0]                                 rsp_ready_i,
    input logic      [             Cores-1:0]                                 snp_ready_i,
    input logic                                                               pick_i,
    input logic      [$clog2(NUM_AGENTS)-1:0]                                 pick_agent_i
);

  logic started_q = 1'b0;
  logic init_done_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_i;
    end
  end

  // Initialization ends once. WDAT and SRSP name one of the slices, except
  // in the drop tasks, where they may name any slice. The other tasks take
  // far longer with beats for missing slices, past the CI limit.
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (!init_done_q || init_done_i);
`ifndef MISSING_SLICES
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        assume (32'(wdat_slice_i[a]) < NUM_SLICES);
      end
      for (int unsigned c = 0; c < Cores; c++) begin
        assume (32'(srsp_slice_i[c]) < NUM_SLICES);
      end
`endif
    end
  end

  // Inbound messages
  logic [NUM_AGENTS-1:0] req_valid, wdat_valid;
  req_t [NUM_AGENTS-1:0] req;
  wdat_t [NUM_AGENTS-1:0] wdat;
  logic [Cores-1:0] srsp_valid;
  srsp_t [Cores-1:0] srsp;

  always_comb begin
    req  = '0;
    wdat = '0;
    srsp = '0;
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      req[a].addr   = AddrW'(req_line_i[a]) << LineOffsetW;
      req[a].txn_id = TxnIdW'(req_txn_i[a]);
      wdat[a].slice = wdat_slice_i[a];
    end
    for (int unsigned c = 0; c < Cores; c++) begin
      srsp[c].slice = srsp_slice_i[c];
    end
  end

  // The credit task drives WDAT and SRSP alone, so that a credit returned beyond the first
  // round fits in its depth
`ifdef CREDITS_ONLY
  assign req_valid  = '0;
  assign wdat_valid = wdat_valid_i;
  assign srsp_valid = srsp_valid_i;
`else
  assign req_valid  = req_valid_i;
  assign wdat_valid = wdat_valid_i;
  assign srsp_valid = srsp_valid_i;
`endif

  logic [NUM_AGENTS-1:0] req_credit, wdat_credit;
  logic [Cores-1:0] srsp_credit;
  logic [NUM_AGENTS-1:0] rdat_valid, rsp_valid;
  rdat_t [NUM_AGENTS-1:0] rdat;
  rsp_t [NUM_AGENTS-1:0] rsp;
  logic [Cores-1:0] snp_valid;
  snp_t [Cores-1:0] snp;
  logic [NUM_SLICES-1:0] slice_req_valid, slice_wdat_valid, slice_srsp_valid;
  slice_req_t  [NUM_SLICES-1:0] slice_req;
  slice_wdat_t [NUM_SLICES-1:0] slice_wdat;
  slice_srsp_t [NUM_SLICES-1:0] slice_srsp;
  grant_t [NUM_SLICES-1:0] rdat_grant, rsp_grant, snp_grant;
  route_error_t route_error;

  // An agent never reuses a transaction ID while a request that carries it is outstanding,
  // which covers at least the time the request spends in the router
  logic [NUM_AGENTS-1:0][3:0] txn_inside_q;
  logic [NUM_AGENTS-1:0][3:0] txn_leaves;

  always_comb begin
    txn_leaves = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (slice_req_valid[s] && slice_req_ready_i[s] && 32'(slice_req[s].agent) < NUM_AGENTS) begin
        txn_leaves[slice_req[s].agent][slice_req[s].req.txn_id[1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_inside_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        for (int unsigned txn = 0; txn < 4; txn++) begin
          if (req_valid_i[a] && 32'(req_txn_i[a]) == txn) begin
            txn_inside_q[a][txn] <= 1'b1;
          end else if (txn_leaves[a][txn]) begin
            txn_inside_q[a][txn] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        assume (!req_valid_i[a] || !txn_inside_q[a][req_txn_i[a]]);
      end
    end
  end

  // Outbound messages: a granted RSP or SNP leaves the slice in the next cycle, and a granted
  // RDAT line as beat 0 two cycles after the grant and beat 1 in the one after
  grant_t [NUM_SLICES-1:0] rsp_sent_q, snp_sent_q, rdat_grant_q, rdat_beat0_q, rdat_beat1_q;
  logic [NUM_SLICES-1:0] slice_rdat_valid, slice_rsp_valid, slice_snp_valid;
  slice_rdat_t [NUM_SLICES-1:0] slice_rdat;
  slice_rsp_t  [NUM_SLICES-1:0] slice_rsp;
  slice_snp_t  [NUM_SLICES-1:0] slice_snp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_sent_q   <= '0;
      snp_sent_q   <= '0;
      rdat_grant_q <= '0;
      rdat_beat0_q <= '0;
      rdat_beat1_q <= '0;
    end else begin
      rsp_sent_q   <= rsp_grant;
      snp_sent_q   <= snp_grant;
      rdat_grant_q <= rdat_grant;
      rdat_beat0_q <= rdat_grant_q;
      rdat_beat1_q <= rdat_beat0_q;
    end
  end

  // Pending bits toward the agents, none in the credit tasks
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] rdat_pending, rsp_pending;
  logic [NUM_SLICES-1:0][Cores-1:0] snp_pending;

`ifdef OUTBOUND_IDLE
  assign rdat_pending = '0;
  assign rsp_pending  = '0;
  assign snp_pending  = '0;
`else
  assign rdat_pending = rdat_pending_i;
  assign rsp_pending  = rsp_pending_i;
  assign snp_pending  = snp_pending_i;
`endif

  always_comb begin
    slice_rdat = '0;
    slice_rsp  = '0;
    slice_snp  = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_rsp_valid[s] = rsp_sent_q[s].valid;
      slice_rsp[s].agent = rsp_sent_q[s].agent;
      slice_snp_valid[s] = snp_sent_q[s].valid;
      slice_snp[s].core = core_id_t'(snp_sent_q[s].agent);
      slice_rdat_valid[s] = rdat_beat0_q[s].valid || rdat_beat1_q[s].valid;
      slice_rdat[s].agent = rdat_beat1_q[s].valid ? rdat_beat1_q[s].agent : rdat_beat0_q[s].agent;
      slice_rdat[s].rdat.beat = rdat_beat1_q[s].valid;
      slice_rdat[s].rdat.last = rdat_beat1_q[s].valid;
    end
  end

  smn_router #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_AGENTS(NUM_AGENTS)
  ) u_router (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_i          (init_done_i),
      .req_valid_i          (req_valid),
      .req_i                (req),
      .req_credit_o         (req_credit),
      .wdat_valid_i         (wdat_valid),
      .wdat_i               (wdat),
      .wdat_credit_o        (wdat_credit),
      .srsp_valid_i         (srsp_valid),
      .srsp_i               (srsp),
      .srsp_credit_o        (srsp_credit),
      .rdat_valid_o         (rdat_valid),
      .rdat_o               (rdat),
      .rdat_ready_i         (rdat_ready_i),
      .rsp_valid_o          (rsp_valid),
      .rsp_o                (rsp),
      .rsp_ready_i          (rsp_ready_i),
      .snp_valid_o          (snp_valid),
      .snp_o                (snp),
      .snp_ready_i          (snp_ready_i),
      .slice_req_valid_o    (slice_req_valid),
      .slice_req_o          (slice_req),
      .slice_req_ready_i    (slice_req_ready_i),
      .slice_req_allowance_i(slice_req_allowance_i),
      .slice_wdat_valid_o   (slice_wdat_valid),
      .slice_wdat_o         (slice_wdat),
      .slice_wdat_ready_i   (slice_wdat_ready_i),
      .slice_srsp_valid_o   (slice_srsp_valid),
      .slice_srsp_o         (slice_srsp),
      .slice_srsp_ready_i   (slice_srsp_ready_i),
      .slice_rdat_pending_i (rdat_pending),
      .slice_rdat_grant_o   (rdat_grant),
      .slice_rdat_valid_i   (slice_rdat_valid),
      .slice_rdat_i         (slice_rdat),
      .slice_rsp_pending_i  (rsp_pending),
      .slice_rsp_grant_o    (rsp_grant),
      .slice_rsp_valid_i    (slice_rsp_valid),
      .slice_rsp_i          (slice_rsp),
      .slice_snp_pending_i  (snp_pending),
      .slice_snp_grant_o    (snp_grant),
      .slice_snp_valid_i    (slice_snp_valid),
      .slice_snp_i          (slice_snp),
      .route_error_o        (route_error)
  );

  smn_router_check #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_AGENTS(NUM_AGENTS)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_i),
      .req_valid_i       (req_valid),
      .req_i             (req),
      .req_credit_o      (req_credit),
      .wdat_valid_i      (wdat_valid),
      .wdat_slice_i      (wdat_slice_i),
      .wdat_credit_o     (wdat_credit),
      .wdat_drop_i       (u_router.wdat_drop),
      .srsp_valid_i      (srsp_valid),
      .srsp_slice_i      (srsp_slice_i),
      .srsp_credit_o     (srsp_credit),
      .srsp_drop_i       (u_router.srsp_drop),
      .route_error_o     (route_error),
      .slice_req_valid_o (slice_req_valid),
      .slice_req_o       (slice_req),
      .slice_req_ready_i (slice_req_ready_i),
      .slice_wdat_valid_o(slice_wdat_valid),
      .slice_wdat_o      (slice_wdat),
      .slice_wdat_ready_i(slice_wdat_ready_i),
      .slice_srsp_valid_o(slice_srsp_valid),
      .slice_srsp_o      (slice_srsp),
      .slice_srsp_ready_i(slice_srsp_ready_i),
      .pick_i            (pick_i),
      .pick_agent_i      (pick_agent_i)
  );

  // Outbound messages are neither lost nor made up: an agent takes no more of them than the
  // slices sent it. An RDAT line counts once, at its last beat.
  logic [NUM_AGENTS-1:0][3:0] rdat_inside_q, rsp_inside_q;
  logic [Cores-1:0][3:0] snp_inside_q;
  logic [NUM_AGENTS-1:0] rdat_in, rsp_in, rdat_out, rsp_out;
  logic [Cores-1:0] snp_in, snp_out;

  always_comb begin
    rdat_in = '0;
    rsp_in  = '0;
    snp_in  = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (rdat_beat1_q[s].valid) rdat_in[rdat_beat1_q[s].agent] = 1'b1;
      if (rsp_sent_q[s].valid) rsp_in[rsp_sent_q[s].agent] = 1'b1;
      if (snp_sent_q[s].valid) snp_in[snp_sent_q[s].agent] = 1'b1;
    end
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      rdat_out[a] = rdat_valid[a] && rdat_ready_i[a] && rdat[a].last;
      rsp_out[a]  = rsp_valid[a] && rsp_ready_i[a];
    end
    for (int unsigned c = 0; c < Cores; c++) begin
      snp_out[c] = snp_valid[c] && snp_ready_i[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdat_inside_q <= '0;
      rsp_inside_q  <= '0;
      snp_inside_q  <= '0;
    end else begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        rdat_inside_q[a] <= rdat_inside_q[a] + 4'(rdat_in[a]) - 4'(rdat_out[a]);
        rsp_inside_q[a]  <= rsp_inside_q[a] + 4'(rsp_in[a]) - 4'(rsp_out[a]);
      end
      for (int unsigned c = 0; c < Cores; c++) begin
        snp_inside_q[c] <= snp_inside_q[c] + 4'(snp_in[c]) - 4'(snp_out[c]);
      end
    end
  end

  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent
    RdatSentOnce :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rdat_out[a] || rdat_inside_q[a] != '0);
    RspSentOnce :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rsp_out[a] || rsp_inside_q[a] != '0);
  end

  for (genvar c = 0; c < Cores; c++) begin : g_core
    SnpSentOnce :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !snp_out[c] || snp_inside_q[c] != '0);
  end

`ifdef COVER_OUTBOUND
  // The cover task must reach an outbound message of every network taken by its agent
  RdatTaken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |rdat_out);
  RspTaken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |rsp_out);
  SnpTaken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |snp_out);
`endif

endmodule
