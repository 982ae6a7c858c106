// Error record of a unit that can see two stray messages in one cycle

`include "smn_assert.svh"

module smn_error_record
  import smn_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Strays of two input channels, logged in the cycle they arrive
    input error_event_t first_i,
    input error_event_t second_i,

    // A record that can wait for a free cycle, such as a timeout
    input  logic         other_valid_i,
    input  error_event_t other_i,
    output logic         other_ready_o,

    output error_event_t event_o
);

  // Strays are registered on arrival, because they are found by matching
  // inputs against every tracker late in the cycle. When both channels have
  // one in a cycle, the second is held for a cycle so the log still sees
  // both and sets its overflow flag. Only a third stray that meets the held
  // one is lost, and the next event counts it as dropped.
  error_event_t first_q;
  error_event_t second_q;
  error_event_t held_d;
  error_event_t held_q;
  error_event_t event_d;
  error_event_t event_q;
  logic         lost_d;
  logic         lost_q;

  assign other_ready_o = !held_q.valid && !first_q.valid && !second_q.valid;

  always_comb begin
    event_d = '0;
    held_d  = '0;
    lost_d  = 1'b0;
    if (held_q.valid) begin
      event_d = held_q;
      held_d  = first_q.valid ? first_q : second_q;
      lost_d  = first_q.valid && second_q.valid;
    end else if (first_q.valid) begin
      event_d = first_q;
      held_d  = second_q;
    end else if (second_q.valid) begin
      event_d = second_q;
    end else if (other_valid_i) begin
      event_d = other_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q  <= '0;
      second_q <= '0;
      held_q   <= '0;
      event_q  <= '0;
      lost_q   <= 1'b0;
    end else begin
      first_q  <= first_i.valid ? first_i : '0;
      second_q <= second_i.valid ? second_i : '0;
      held_q   <= held_d;
      event_q  <= event_d;
      lost_q   <= lost_d;
    end
  end

  always_comb begin
    event_o = event_q;
    event_o.dropped = $bits(event_o.dropped)'(lost_q);
  end

  `SMN_ASSERT(OtherOnlyWhenFree, other_valid_i && other_ready_o |=> event_o.valid)
  `SMN_ASSERT_KNOWN(FirstKnown, first_i.valid)
  `SMN_ASSERT_KNOWN(SecondKnown, second_i.valid)
  `SMN_COVER(RecordHeld, held_q.valid)
  `SMN_COVER(RecordLost, lost_q)

endmodule
