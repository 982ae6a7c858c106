// Proof harness of smn_snoop_engine: two cores, free grants, answers and data after one reset cycle

module smn_snoop_engine_formal
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned TRACKERS = 2,
    parameter int unsigned CORES = 2,
    parameter int unsigned MAX_TIMEOUT = 4
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic           [        15:0] timeout_i,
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

  // One timeout for the whole run
  logic [15:0] timeout;
  logic [15:0] timeout_prev_q;

  assign timeout = timeout_i;

  always_ff @(posedge clk_i) timeout_prev_q <= timeout_i;

  always_comb begin
    assume (timeout != '0 && 32'(timeout) <= MAX_TIMEOUT);
    if (started_q) assume (timeout == timeout_prev_q);
  end

  slice_cfg_t cfg;

  always_comb begin
    cfg = '0;
    cfg.timeout = timeout;
  end

  logic                          request_ready;
  logic                          done_valid;
  snoop_done_t                   done;
  core_vec_t                     snp_pending;
  logic                          snp_valid;
  slice_snp_t                    snp;
  logic                          linebuf_write_valid;
  linebuf_write_t                linebuf_write;
  logic                          wb_data_valid;
  wb_data_t                      wb_data;
  core_vec_t      [TRACKERS-1:0] owed_cores;
  error_event_t                  error_event;
  logic                          late_accept_valid;
  tracker_id_t                   late_accept_tracker;

  smn_snoop_engine #(
      .TRACKERS   (TRACKERS),
      .SLICE_INDEX(0)
  ) u_snoop (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .cfg_i                (cfg),
      .request_valid_i      (request_valid_i),
      .request_i            (request_i),
      .request_ready_o      (request_ready),
      .done_valid_o         (done_valid),
      .done_o               (done),
      .snp_pending_o        (snp_pending),
      .snp_grant_i          (snp_grant_i),
      .snp_valid_o          (snp_valid),
      .snp_o                (snp),
      .srsp_valid_i         (srsp_valid_i),
      .srsp_i               (srsp_i),
      .wdat_valid_i         (wdat_valid_i),
      .wdat_i               (wdat_i),
      .snp_taken_i          (snp_taken_i),
      .linebuf_write_valid_o(linebuf_write_valid),
      .linebuf_write_o      (linebuf_write),
      .wb_data_valid_o      (wb_data_valid),
      .wb_data_o            (wb_data),
      .owed_cores_o         (owed_cores),
      .late_accept_valid_o  (late_accept_valid),
      .late_accept_tracker_o(late_accept_tracker),
      .error_event_o        (error_event)
  );

  smn_snoop_engine_check #(
      .TRACKERS   (TRACKERS),
      .SLICE_INDEX(0)
  ) u_check (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .timeout_i            (timeout),
      .request_valid_i      (request_valid_i),
      .request_i            (request_i),
      .request_ready_o      (request_ready),
      .done_valid_o         (done_valid),
      .done_o               (done),
      .snp_valid_o          (snp_valid),
      .snp_o                (snp),
      .srsp_valid_i         (srsp_valid_i),
      .srsp_i               (srsp_i),
      .wdat_valid_i         (wdat_valid_i),
      .wdat_i               (wdat_i),
      .snp_taken_i          (snp_taken_i),
      .linebuf_write_valid_o(linebuf_write_valid),
      .linebuf_write_o      (linebuf_write),
      .wb_data_valid_o      (wb_data_valid),
      .wb_data_o            (wb_data),
      .owed_cores_o         (owed_cores)
  );

  // Trackers hold a refused request, and name a slot and at least one core
  logic           held_q;
  snoop_request_t held_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
      held_request_q <= '0;
    end else begin
      held_q <= request_valid_i && !request_ready;
      held_request_q <= request_i;
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!held_q || (request_valid_i && request_i == held_request_q));
      assume (!request_valid_i || (32'(request_i.tracker) < TRACKERS &&
                                   request_i.cores != '0 &&
                                   (request_i.cores >> CORES) == '0));
    end
  end

  // The router grants only a core with a pending snoop, and messages come from the first cores
  always_comb begin
    if (rst_ni) begin
      assume (!snp_grant_i.valid ||
              (32'(snp_grant_i.agent) < CORES && snp_pending[snp_grant_i.agent[CoreW-1:0]]));
      assume (32'(srsp_i.core) < CORES);
      assume (32'(wdat_i.agent) < CORES);
    end
  end

endmodule
