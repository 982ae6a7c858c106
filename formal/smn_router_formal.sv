// Proof harness of smn_router: three agents and two slices, free traffic after one reset cycle

module smn_router_formal
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 2,
    parameter int unsigned AGENTS = 3
) (
    input logic                                                          clk_i,
    input logic                                                          rst_ni,
    input logic                                                          init_done_i,
    input logic      [           AGENTS-1:0]                             req_valid_i,
    input logic      [           AGENTS-1:0][       1:0]                 req_line_i,
    input logic      [           AGENTS-1:0][       1:0]                 req_txn_i,
    input logic      [           AGENTS-1:0]                             wdat_valid_i,
    input slice_id_t [           AGENTS-1:0]                             wdat_slice_i,
    input logic      [           AGENTS-1:0]                             srsp_valid_i,
    input slice_id_t [           AGENTS-1:0]                             srsp_slice_i,
    input logic      [       NUM_SLICES-1:0]                             slice_req_ready_i,
    input logic      [       NUM_SLICES-1:0][AGENTS-1:0][AllowanceW-1:0] slice_req_allowance_i,
    input logic      [       NUM_SLICES-1:0]                             slice_wdat_ready_i,
    input logic      [       NUM_SLICES-1:0]                             slice_srsp_ready_i,
    input logic                                                          pick_first_i,
    input logic                                                          pick_second_i,
    input logic      [$clog2(NumAgents)-1:0]                             pick_agent_i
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

  // Initialization ends once, and messages name one of the slices
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (rst_ni) begin
      assume (!init_done_q || init_done_i);
      for (int unsigned a = 0; a < AGENTS; a++) begin
        assume (32'(wdat_slice_i[a]) < NUM_SLICES);
        assume (32'(srsp_slice_i[a]) < NUM_SLICES);
      end
    end
  end

  // Ports beyond the first few stay idle
  logic [NumAgents-1:0] req_valid, wdat_valid;
  req_t [NumAgents-1:0] req;
  wdat_t [NumAgents-1:0] wdat;
  logic [NumCores-1:0] srsp_valid;
  srsp_t [NumCores-1:0] srsp;
  logic [NUM_SLICES-1:0][NumAgents-1:0][AllowanceW-1:0] allowance;

  always_comb begin
    req_valid = '0;
    wdat_valid = '0;
    srsp_valid = '0;
    req = '0;
    wdat = '0;
    srsp = '0;
    allowance = '0;
    for (int unsigned a = 0; a < AGENTS; a++) begin
      req_valid[a]  = req_valid_i[a];
      req[a].addr   = AddrW'(req_line_i[a]) << LineOffsetW;
      req[a].txn_id = TxnIdW'(req_txn_i[a]);
      wdat_valid[a] = wdat_valid_i[a];
      wdat[a].slice = wdat_slice_i[a];
      srsp_valid[a] = srsp_valid_i[a];
      srsp[a].slice = srsp_slice_i[a];
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        allowance[s][a] = slice_req_allowance_i[s][a];
      end
    end
  end

  logic [NumAgents-1:0] req_credit, wdat_credit;
  logic [NumCores-1:0] srsp_credit;
  logic [NumAgents-1:0] rdat_valid, rsp_valid;
  rdat_t [NumAgents-1:0] rdat;
  rsp_t  [NumAgents-1:0] rsp;
  logic  [ NumCores-1:0] snp_valid;
  snp_t  [ NumCores-1:0] snp;
  logic [NUM_SLICES-1:0] slice_req_valid, slice_wdat_valid, slice_srsp_valid;
  slice_req_t  [NUM_SLICES-1:0] slice_req;
  slice_wdat_t [NUM_SLICES-1:0] slice_wdat;
  slice_srsp_t [NUM_SLICES-1:0] slice_srsp;
  grant_t [NUM_SLICES-1:0] rdat_grant, rsp_grant, snp_grant;

  // An agent never reuses a transaction ID while a request that carries it is outstanding,
  // which covers at least the time the request spends in the router
  logic [AGENTS-1:0][3:0] txn_inside_q;
  logic [AGENTS-1:0][3:0] txn_leaves;

  always_comb begin
    txn_leaves = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (slice_req_valid[s] && slice_req_ready_i[s] && 32'(slice_req[s].agent) < AGENTS) begin
        txn_leaves[slice_req[s].agent][slice_req[s].req.txn_id[1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      txn_inside_q <= '0;
    end else begin
      for (int unsigned a = 0; a < AGENTS; a++) begin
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
      for (int unsigned a = 0; a < AGENTS; a++) begin
        assume (!req_valid_i[a] || !txn_inside_q[a][req_txn_i[a]]);
      end
    end
  end

  smn_router #(
      .NUM_SLICES(NUM_SLICES)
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
      .rdat_ready_i         ('1),
      .rsp_valid_o          (rsp_valid),
      .rsp_o                (rsp),
      .rsp_ready_i          ('1),
      .snp_valid_o          (snp_valid),
      .snp_o                (snp),
      .snp_ready_i          ('1),
      .slice_req_valid_o    (slice_req_valid),
      .slice_req_o          (slice_req),
      .slice_req_ready_i    (slice_req_ready_i),
      .slice_req_allowance_i(allowance),
      .slice_wdat_valid_o   (slice_wdat_valid),
      .slice_wdat_o         (slice_wdat),
      .slice_wdat_ready_i   (slice_wdat_ready_i),
      .slice_srsp_valid_o   (slice_srsp_valid),
      .slice_srsp_o         (slice_srsp),
      .slice_srsp_ready_i   (slice_srsp_ready_i),
      .slice_rdat_pending_i ('0),
      .slice_rdat_grant_o   (rdat_grant),
      .slice_rdat_valid_i   ('0),
      .slice_rdat_i         ('0),
      .slice_rsp_pending_i  ('0),
      .slice_rsp_grant_o    (rsp_grant),
      .slice_rsp_valid_i    ('0),
      .slice_rsp_i          ('0),
      .slice_snp_pending_i  ('0),
      .slice_snp_grant_o    (snp_grant),
      .slice_snp_valid_i    ('0),
      .slice_snp_i          ('0)
  );

  smn_router_check #(
      .NUM_SLICES(NUM_SLICES)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_i       (init_done_i),
      .req_valid_i       (req_valid),
      .req_i             (req),
      .req_credit_o      (req_credit),
      .wdat_valid_i      (wdat_valid),
      .wdat_credit_o     (wdat_credit),
      .srsp_valid_i      (srsp_valid),
      .srsp_credit_o     (srsp_credit),
      .slice_req_valid_o (slice_req_valid),
      .slice_req_o       (slice_req),
      .slice_req_ready_i (slice_req_ready_i),
      .slice_wdat_valid_o(slice_wdat_valid),
      .slice_wdat_o      (slice_wdat),
      .slice_wdat_ready_i(slice_wdat_ready_i),
      .slice_srsp_valid_o(slice_srsp_valid),
      .slice_srsp_o      (slice_srsp),
      .slice_srsp_ready_i(slice_srsp_ready_i),
      .pick_first_i      (pick_first_i),
      .pick_second_i     (pick_second_i),
      .pick_agent_i      (pick_agent_i)
  );

endmodule
