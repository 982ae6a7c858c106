// Victim event counts: per-class windowed counts with thresholds, per-agent
// counts, the swap register and the core interrupt status
//
// Every slice registers its events at its output, and the monitor registers
// them again on entry because they come from across the LLC. It reduces them
// in one stage to an increment per count and a rank per event in slice
// order, and adds the increments in the next, so an event is counted three
// cycles after its victim choice commits and the window, the software writes
// and the swap all act on that add. A crossing is found beside the add from
// the gap between the threshold and the old count, and it belongs to the
// event whose rank equals that gap. Alarm and interrupt bits are set one
// cycle after the update.

`include "smn_assert.svh"

module smn_monitor_counts
  import smn_pkg::*;
  import smn_reg_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16
) (
    input logic clk_i,
    input logic rst_ni,

    input victim_event_t [NUM_SLICES-1:0] victim_event_i,

    // Register write, landing at the end of this cycle
    input logic              write_i,
    input count_reg_e        write_reg_i,
    input logic       [ 4:0] write_index_i,
    input logic       [31:0] write_data_i,

    // Register state
    output logic [NumClasses-1:0][31:0] rand_thresh_o,
    output logic [NumClasses-1:0][31:0] xcore_thresh_o,
    output logic [NumClasses-1:0][31:0] rand_count_o,
    output logic [NumClasses-1:0][31:0] xcore_count_o,
    output logic [           4:0]       swap_select_o,
    output logic [          31:0]       swap_data_o,
    output logic [          31:0]       window_length_o,
    output logic [          31:0]       window_seq_o,
    output logic [           3:0]       io_irq_core_o,
    output logic [ NumAgents-1:0][31:0] caused_count_o,
    output logic [ NumAgents-1:0][31:0] received_count_o,
    output logic [  NumCores-1:0]       irq_status_o,
    output logic [NumClasses-1:0]       rand_alarm_o,
    output logic [NumClasses-1:0]       xcore_alarm_o
);

  // Count i is the random-tier count of class i for i below NumClasses and
  // the cross-core count of class i - NumClasses above
  localparam int unsigned Counts = 2 * NumClasses;
  localparam int unsigned IncW = $clog2(NUM_SLICES + 1);

  function automatic logic [IncW-1:0] popcount(logic [NUM_SLICES-1:0] bits);
    logic [IncW-1:0] total;
    total = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) total += IncW'(bits[s]);
    return total;
  endfunction

  // ---------------------------------------------------------------------
  // Register writes
  // ---------------------------------------------------------------------

  logic [NumAgents-1:0] index_select, caused_write, received_write;
  logic [NumClasses-1:0] class_select;
  logic [Counts-1:0] thresh_write, count_write;
  logic swap_write, window_write;

  assign index_select = write_i ? NumAgents'(1) << write_index_i : '0;
  assign class_select = index_select[NumClasses-1:0];
  assign thresh_write = {
    (write_reg_i == CountRegXcoreThresh) ? class_select : '0,
    (write_reg_i == CountRegRandThresh) ? class_select : '0
  };
  assign count_write = {
    (write_reg_i == CountRegXcoreCount) ? class_select : '0,
    (write_reg_i == CountRegRandCount) ? class_select : '0
  };
  assign caused_write = (write_reg_i == CountRegCaused) ? index_select : '0;
  assign received_write = (write_reg_i == CountRegReceived) ? index_select : '0;
  assign swap_write = write_i && write_reg_i == CountRegSwapData;
  assign window_write = write_i && write_reg_i == CountRegWindowLength;

  // ---------------------------------------------------------------------
  // Stage 1: events as they arrive
  // ---------------------------------------------------------------------

  victim_event_t [NUM_SLICES-1:0] event_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q <= victim_event_i;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 2: events of each count and their number
  // ---------------------------------------------------------------------

  logic [Counts-1:0][NUM_SLICES-1:0] hit_d, hit_q;
  logic [Counts-1:0][IncW-1:0] class_inc_d, class_inc_q;
  logic [NumAgents-1:0][IncW-1:0] caused_inc_d, caused_inc_q;
  logic [NumCores-1:0][IncW-1:0] received_inc_d, received_inc_q;
  agent_id_t [NUM_SLICES-1:0] agent_q;
  logic [1:0][NUM_SLICES-1:0][IncW-1:0] rank_d, rank_q;

  always_comb begin
    for (int unsigned c = 0; c < NumClasses; c++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        hit_d[c][s] = event_q[s].valid && event_q[s].cls == class_id_t'(c)
            && event_q[s].tier == TierRandom;
        hit_d[NumClasses+c][s] = event_q[s].valid && event_q[s].cls == class_id_t'(c)
            && event_q[s].cross_core;
      end
    end
    for (int unsigned i = 0; i < Counts; i++) class_inc_d[i] = popcount(hit_d[i]);

    // Rank of each event among the events of its own count, from 1
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      logic [NUM_SLICES-1:0] same_random, same_cross;
      for (int unsigned t = 0; t < NUM_SLICES; t++) begin
        same_random[t] = t <= s && event_q[t].valid && event_q[t].tier == TierRandom
            && event_q[t].cls == event_q[s].cls;
        same_cross[t] = t <= s && event_q[t].valid && event_q[t].cross_core
            && event_q[t].cls == event_q[s].cls;
      end
      rank_d[0][s] = popcount(same_random);
      rank_d[1][s] = popcount(same_cross);
    end

    for (int unsigned a = 0; a < NumAgents; a++) begin
      logic [NUM_SLICES-1:0] caused;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        caused[s] = event_q[s].valid && event_q[s].cross_core && event_q[s].agent == agent_id_t'(a);
      end
      caused_inc_d[a] = popcount(caused);
    end

    // Every holder other than the requester receives one
    for (int unsigned k = 0; k < NumCores; k++) begin
      logic [NUM_SLICES-1:0] received;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        received[s] = event_q[s].valid && event_q[s].victim_core_valid[k]
            && event_q[s].agent != agent_id_t'(k);
      end
      received_inc_d[k] = popcount(received);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q <= '0;
      rank_q <= '0;
      class_inc_q <= '0;
      caused_inc_q <= '0;
      received_inc_q <= '0;
      agent_q <= '0;
    end else begin
      hit_q <= hit_d;
      rank_q <= rank_d;
      class_inc_q <= class_inc_d;
      caused_inc_q <= caused_inc_d;
      received_inc_q <= received_inc_d;
      for (int unsigned s = 0; s < NUM_SLICES; s++) agent_q[s] <= event_q[s].agent;
    end
  end

  // ---------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------

  logic [31:0] window_length_q, remaining_q, window_seq_q;
  logic window_last_q, window_close;
  logic [31:0] next_length;

  // The last-cycle flag is registered so that the close reaching every
  // count comes from a flop or a write strobe, not from a 32-bit compare
  assign window_close = window_last_q || window_write;
  assign next_length  = window_write ? write_data_i : window_length_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_length_q <= WindowLengthReset;
      remaining_q <= WindowLengthReset;
      window_last_q <= (WindowLengthReset == '0);
      window_seq_q <= '0;
    end else begin
      window_length_q <= next_length;
      if (window_close) begin
        remaining_q   <= next_length;
        window_last_q <= (next_length == '0);
        window_seq_q  <= window_seq_q + 1'b1;
      end else begin
        remaining_q   <= remaining_q - 1'b1;
        window_last_q <= (remaining_q == 32'd1);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stage 3: class counts and crossings
  // ---------------------------------------------------------------------

  logic [Counts-1:0][31:0] thresh_q, count_q, count_sum;
  logic [Counts-1:0] crossing_d, crossing_q;
  agent_id_t [Counts-1:0] crossing_agent_d, crossing_agent_q;
  logic [ 4:0] swap_select_q;
  logic [31:0] swap_data_q;

  always_comb begin
    for (int unsigned i = 0; i < Counts; i++) begin
      logic [  32:0] sum;
      logic [IncW:0] low_gap;
      logic [31:IncW] thresh_high, count_high;
      logic same_high, next_high;

      sum = {1'b0, count_q[i]} + 33'(class_inc_q[i]);
      count_sum[i] = sum[32] ? '1 : sum[31:0];

      // The count crosses when it is below the threshold by at most the
      // increment, which is below 2^IncW. We take the threshold minus the
      // count from its low bits and an equality of the high bits, so that
      // no 32-bit subtract sits in front of the crossing flop. A plain write
      // discards the events of its cycle.
      low_gap = {1'b0, thresh_q[i][IncW-1:0]} - {1'b0, count_q[i][IncW-1:0]};
      thresh_high = thresh_q[i][31:IncW];
      count_high = count_q[i][31:IncW];
      same_high = thresh_high == count_high;
      next_high = thresh_high != '0 && thresh_high - 1'b1 == count_high;
      crossing_d[i] = low_gap[IncW-1:0] != '0 && low_gap[IncW-1:0] <= class_inc_q[i]
          && (low_gap[IncW] ? next_high : same_high) && !count_write[i];

      // The event that brings the count to the threshold
      crossing_agent_d[i] = '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (hit_q[i][s] && rank_q[i/NumClasses][s] == low_gap[IncW-1:0]) begin
          crossing_agent_d[i] |= agent_q[s];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      thresh_q <= '0;
      count_q <= '0;
      crossing_q <= '0;
      crossing_agent_q <= '0;
      swap_select_q <= '0;
      swap_data_q <= '0;
    end else begin
      crossing_q <= crossing_d;
      crossing_agent_q <= crossing_agent_d;
      for (int unsigned i = 0; i < Counts; i++) begin
        if (thresh_write[i]) thresh_q[i] <= write_data_i;
        if (count_write[i]) begin
          count_q[i] <= write_data_i;
        end else if (swap_write && swap_select_q == 5'(i)) begin
          count_q[i] <= write_data_i;
        end else if (window_close) begin
          count_q[i] <= '0;
        end else begin
          count_q[i] <= count_sum[i];
        end
      end
      if (write_i && write_reg_i == CountRegSwapSelect) swap_select_q <= write_data_i[4:0];
      if (swap_write) swap_data_q <= count_sum[swap_select_q];
    end
  end

  // ---------------------------------------------------------------------
  // Per-agent counts, free running and wrapping
  // ---------------------------------------------------------------------

  logic [NumAgents-1:0][31:0] caused_q, received_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      caused_q   <= '0;
      received_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NumAgents; a++) begin
        if (caused_write[a]) begin
          caused_q[a] <= write_data_i;
        end else begin
          caused_q[a] <= caused_q[a] + 32'(caused_inc_q[a]);
        end
        if (received_write[a]) begin
          received_q[a] <= write_data_i;
        end else if (a < NumCores) begin
          received_q[a] <= received_q[a] + 32'(received_inc_q[a]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stage 4: alarms and core interrupts
  // ---------------------------------------------------------------------

  logic [3:0] io_irq_core_q;
  logic [NumCores-1:0] irq_status_q, irq_set;
  logic [NumClasses-1:0] rand_alarm_q, xcore_alarm_q;
  logic [NumCores-1:0] irq_clear;
  logic [NumClasses-1:0] rand_clear, xcore_clear;

  // A bit set in the cycle of its clearing write stays set
  assign irq_clear   = (write_i && write_reg_i == CountRegIrqStatus) ? write_data_i[15:0] : '0;
  assign rand_clear  = (write_i && write_reg_i == CountRegRandAlarm) ? write_data_i[15:0] : '0;
  assign xcore_clear = (write_i && write_reg_i == CountRegXcoreAlarm) ? write_data_i[15:0] : '0;

  always_comb begin
    irq_set = '0;
    for (int unsigned i = 0; i < Counts; i++) begin
      if (crossing_q[i]) begin
        if (crossing_agent_q[i] == agent_id_t'(IoAgent)) begin
          irq_set[io_irq_core_q] = 1'b1;
        end else begin
          irq_set[crossing_agent_q[i][3:0]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_irq_core_q <= '0;
      irq_status_q  <= '0;
      rand_alarm_q  <= '0;
      xcore_alarm_q <= '0;
    end else begin
      if (write_i && write_reg_i == CountRegIoIrqCore) io_irq_core_q <= write_data_i[3:0];
      irq_status_q  <= (irq_status_q & ~irq_clear) | irq_set;
      rand_alarm_q  <= (rand_alarm_q & ~rand_clear) | crossing_q[NumClasses-1:0];
      xcore_alarm_q <= (xcore_alarm_q & ~xcore_clear) | crossing_q[Counts-1:NumClasses];
    end
  end

  // ---------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------

  assign rand_thresh_o = thresh_q[NumClasses-1:0];
  assign xcore_thresh_o = thresh_q[Counts-1:NumClasses];
  assign rand_count_o = count_q[NumClasses-1:0];
  assign xcore_count_o = count_q[Counts-1:NumClasses];
  assign swap_select_o = swap_select_q;
  assign swap_data_o = swap_data_q;
  assign window_length_o = window_length_q;
  assign window_seq_o = window_seq_q;
  assign io_irq_core_o = io_irq_core_q;
  assign caused_count_o = caused_q;
  assign received_count_o = received_q;
  assign irq_status_o = irq_status_q;
  assign rand_alarm_o = rand_alarm_q;
  assign xcore_alarm_o = xcore_alarm_q;

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_check
    `SMN_ASSERT_KNOWN(EventValidKnown, victim_event_i[s].valid)
    `SMN_ASSERT_VALID_KNOWN(EventKnown, victim_event_i[s].valid, victim_event_i[s])
    `SMN_ASSERT(EventAgentInRange,
                victim_event_i[s].valid |-> victim_event_i[s].agent < agent_id_t'(NumAgents))
  end

  for (genvar i = 0; i < Counts; i++) begin : g_count_check
    `SMN_ASSERT(CrossingAsDefined,
                crossing_d[i] == (count_q[i] < thresh_q[i] && !count_write[i]
                    && {1'b0, count_q[i]} + 33'(class_inc_q[i]) >= {1'b0, thresh_q[i]}))
    // Exactly one event of the update matches the gap of a crossing
    `SMN_ASSERT(
        CrossingHasOneEvent,
        crossing_d[i] |-> $onehot(attributed_slices(hit_q[i], IncW'(thresh_q[i] - count_q[i]))))
  end

  `SMN_ASSERT_KNOWN(WriteKnown, write_i)
  `SMN_ASSERT(WriteIndexInRange, write_i |-> 32'(write_index_i) < NumAgents)
  `SMN_COVER(CrossingOnClose, |crossing_d && window_close)
  `SMN_COVER(CrossingOnSwap, |crossing_d && swap_write)
  `SMN_COVER(SeveralSlicesCross, $countones(crossing_d) > 1)

  function automatic logic [NUM_SLICES-1:0] attributed_slices(logic [NUM_SLICES-1:0] hits,
                                                              logic [IncW-1:0] gap);
    logic [NUM_SLICES-1:0] match;
    logic [IncW-1:0] running;
    running = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      running += IncW'(hits[s]);
      match[s] = hits[s] && running == gap;
    end
    return match;
  endfunction

endmodule
