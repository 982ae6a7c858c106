// Proof harness of smn_monitor_errors: free events, router drops, clears and count writes after
// one reset cycle

module smn_monitor_errors_formal
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 3
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input error_event_t [NUM_SLICES-1:0] error_event_i,
    input route_error_t                  route_error_i,
    input logic                          clear_i,
    input logic                          tag_count_write_i,
    input logic                          data_count_write_i,
    input logic                          drop_count_write_i,
    input logic         [          31:0] count_value_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  logic valid, overflow, beat;
  error_kind_e kind;
  slice_id_t slice;
  logic [10:0] set;
  way_t way;
  agent_id_t agent;
  opcode_e opcode;
  line_addr_t line_addr;
  logic [31:0] tag_count, data_count, drop_count;

  smn_monitor_errors #(
      .NUM_SLICES(NUM_SLICES)
  ) u_errors (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .error_event_i     (error_event_i),
      .route_error_i     (route_error_i),
      .clear_i           (clear_i),
      .tag_count_write_i (tag_count_write_i),
      .data_count_write_i(data_count_write_i),
      .drop_count_write_i(drop_count_write_i),
      .count_value_i     (count_value_i),
      .valid_o           (valid),
      .overflow_o        (overflow),
      .kind_o            (kind),
      .slice_o           (slice),
      .set_o             (set),
      .way_o             (way),
      .beat_o            (beat),
      .agent_o           (agent),
      .opcode_o          (opcode),
      .line_addr_o       (line_addr),
      .tag_count_o       (tag_count),
      .data_count_o      (data_count),
      .drop_count_o      (drop_count)
  );

  smn_monitor_errors_check #(
      .NUM_SLICES(NUM_SLICES)
  ) u_check (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .error_event_i     (error_event_i),
      .route_error_i     (route_error_i),
      .clear_i           (clear_i),
      .tag_count_write_i (tag_count_write_i),
      .data_count_write_i(data_count_write_i),
      .drop_count_write_i(drop_count_write_i),
      .valid_o           (valid),
      .overflow_o        (overflow),
      .kind_o            (kind),
      .slice_o           (slice),
      .set_o             (set),
      .way_o             (way),
      .beat_o            (beat),
      .agent_o           (agent),
      .opcode_o          (opcode),
      .line_addr_o       (line_addr),
      .tag_count_o       (tag_count),
      .data_count_o      (data_count),
      .drop_count_o      (drop_count)
  );

endmodule
