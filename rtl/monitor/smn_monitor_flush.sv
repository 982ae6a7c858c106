// Flush engine: flush of one way, or CleanShared and CleanInvalid over a range
//
// A start copies the way or the range into the engine, so later register
// writes do not disturb a running flush. A range is walked one line a cycle
// in increasing line address, each step held on its slice's maintenance port
// until that port takes it. BUSY stays set until every step taken has been
// reported done by its slice, then DONE is set, and ERROR collects the error
// flags of the done reports. The done reports come from across the LLC, so
// they are registered on entry and counted a cycle later.

`include "smn_assert.svh"

module smn_monitor_flush
  import smn_pkg::*;
  import smn_reg_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned SETS = 2048
) (
    input logic clk_i,
    input logic rst_ni,

    // Register write, landing at the end of this cycle
    input logic              write_i,
    input flush_reg_e        write_reg_i,
    input logic       [31:0] write_data_i,

    // Register state
    output logic [1:0] kind_o,
    output logic [31:0] way_word_o,
    output line_addr_t start_line_o,
    output line_addr_t end_line_o,
    output logic busy_o,
    output logic done_o,
    output logic error_o,

    // Slices
    output logic        [NUM_SLICES-1:0] maint_valid_o,
    output maint_req_t  [NUM_SLICES-1:0] maint_o,
    input  logic        [NUM_SLICES-1:0] maint_ready_i,
    input  maint_done_t [NUM_SLICES-1:0] maint_done_i
);

  localparam int unsigned SliceBits = $clog2(NUM_SLICES);
  localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? SliceBits : 1;
  localparam int unsigned DoneW = $clog2(NUM_SLICES + 1);
  // Steps taken and not yet done, at most the slices' maintenance trackers
  // and the steps in their pipelines
  localparam int unsigned OutstandingW = 10;

  // ---------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------

  logic [1:0] kind_q;
  slice_id_t way_slice_q;
  way_t way_q;
  logic [10:0] set_q;
  line_addr_t start_line_q, end_line_q;
  logic start;

  assign start = write_i && write_reg_i == FlushRegCtrl && write_data_i[0];

  logic [1:0] start_kind;
  assign start_kind = write_data_i[2:1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= '0;
      way_slice_q <= '0;
      way_q <= '0;
      set_q <= '0;
      start_line_q <= '0;
      end_line_q <= '0;
    end else if (write_i) begin
      case (write_reg_i)
        FlushRegCtrl: kind_q <= write_data_i[2:1];
        FlushRegWay: begin
          way_slice_q <= write_data_i[3:0];
          way_q <= write_data_i[7:4];
          set_q <= write_data_i[26:16];
        end
        FlushRegStartLo: start_line_q[25:0] <= write_data_i[31:6];
        FlushRegStartHi: start_line_q[LineAddrW-1:26] <= write_data_i[13:0];
        FlushRegEndLo: end_line_q[25:0] <= write_data_i[31:6];
        FlushRegEndHi: end_line_q[LineAddrW-1:26] <= write_data_i[13:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------

  logic busy_q, done_q, error_q;
  logic step_valid_q, step_last_q;
  maint_req_t step_q;
  logic [SliceIdxW-1:0] step_slice_q;
  logic [NUM_SLICES-1:0] slice_idle_q;
  line_addr_t next_line_q, walk_end_q;
  logic [OutstandingW-1:0] outstanding_q;
  maint_done_t [NUM_SLICES-1:0] maint_done_q;
  logic taken, taken_q, finish;
  logic [DoneW-1:0] done_count;
  logic done_error;

  // A take is counted a cycle late, so that no adder sits behind the slices'
  // readies, and the finish waits for that count
  assign taken  = |(~slice_idle_q & maint_ready_i);
  assign finish = busy_q && !step_valid_q && !taken_q && outstanding_q == '0;

  // The line after the next one is a net of its own, so that synthesis does
  // not fold the take into the increment's carry chain as its carry in
  (* keep *) line_addr_t line_after_next;
  assign line_after_next = next_line_q + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_done_q <= '0;
    end else begin
      maint_done_q <= maint_done_i;
    end
  end

  always_comb begin
    done_count = '0;
    done_error = 1'b0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      done_count += DoneW'(maint_done_q[s].valid);
      done_error |= maint_done_q[s].valid && maint_done_q[s].err;
    end
  end

  // Each slice's valid has a flop of its own, so no slice decode sits in
  // front of the ports
  function automatic logic [NUM_SLICES-1:0] slice_onehot(logic [SliceIdxW-1:0] slice);
    return NUM_SLICES'(1) << slice;
  endfunction

  logic [SliceIdxW-1:0] start_slice, next_slice;

  always_comb begin
    if (start_kind == 2'(MaintFlushWay)) begin
      start_slice = way_slice_q[SliceIdxW-1:0];
    end else begin
      start_slice = SliceIdxW'(slice_of(start_line_q, SliceBits));
    end
    next_slice = SliceIdxW'(slice_of(next_line_q, SliceBits));
  end

  // Next step
  logic step_load;
  maint_req_t start_step, step_next;

  always_comb begin
    if (start_kind == 2'(MaintFlushWay)) begin
      start_step = '{kind: MaintFlushWay, set: set_q, way: way_q, line_addr: '0};
    end else begin
      start_step = '{
          kind: maint_kind_e'(start_kind),
          set: '0,
          way: '0,
          line_addr: start_line_q
      };
    end
  end

  always_comb begin
    step_load = 1'b0;
    step_next = step_q;
    if (start) begin
      step_load = 1'b1;
      step_next = start_step;
    end else if (taken && !step_last_q) begin
      step_load = 1'b1;
      step_next.line_addr = next_line_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      done_q <= 1'b0;
      error_q <= 1'b0;
      step_valid_q <= 1'b0;
      step_last_q <= 1'b0;
      step_q <= '0;
      step_slice_q <= '0;
      slice_idle_q <= '1;
      next_line_q <= '0;
      walk_end_q <= '0;
      taken_q <= 1'b0;
      outstanding_q <= '0;
    end else begin
      taken_q <= taken;
      outstanding_q <= outstanding_q + OutstandingW'(taken_q) - OutstandingW'(done_count);
      if (step_load) step_q <= step_next;

      // Clears of DONE and ERROR lose to a set in the same cycle
      if (write_i && write_reg_i == FlushRegStatus) begin
        if (write_data_i[1]) done_q <= 1'b0;
        if (write_data_i[2]) error_q <= 1'b0;
      end
      if (done_error) error_q <= 1'b1;
      if (finish) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end

      if (start) begin
        busy_q <= 1'b1;
        done_q <= 1'b0;
        error_q <= 1'b0;
        step_valid_q <= 1'b1;
        step_slice_q <= start_slice;
        slice_idle_q <= ~slice_onehot(start_slice);
        walk_end_q <= end_line_q;
        if (start_kind == 2'(MaintFlushWay)) begin
          step_last_q <= 1'b1;
        end else begin
          step_last_q <= (start_line_q == end_line_q);
          next_line_q <= start_line_q + 1'b1;
        end
      end else if (taken) begin
        if (step_last_q) begin
          step_valid_q <= 1'b0;
          slice_idle_q <= '1;
        end else begin
          step_slice_q <= next_slice;
          slice_idle_q <= ~slice_onehot(next_slice);
          step_last_q  <= (next_line_q == walk_end_q);
          next_line_q  <= line_after_next;
        end
      end
    end
  end

  // The valids and the step copies below are held inverted. The library's
  // only flop with a reset has an inverted output, so each port is then
  // driven by its flop alone, as its budget needs.
  assign maint_valid_o = ~slice_idle_q;

  // Every slice's step port has a flop copy of its own, because one flop
  // cannot drive the route to all 16 slices in time. The keep attribute
  // stops synthesis from joining the equal copies. A copy is loaded with the
  // next line ahead of time while another slice holds the current step, so
  // that only the slice's own ready enables it, and not the take of all 16.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_port
    (* keep *) maint_req_t port_step_n_q;
    logic next_here, load_next;

    assign next_here = step_valid_q && !step_last_q && next_slice == SliceIdxW'(s);
    assign load_next = next_here && (step_slice_q != SliceIdxW'(s) || maint_ready_i[s]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_step_n_q <= '1;
      end else if (start) begin
        port_step_n_q <= ~start_step;
      end else if (load_next) begin
        port_step_n_q.line_addr <= ~next_line_q;
      end
    end

    assign maint_o[s] = ~port_step_n_q;

    `SMN_ASSERT(CopyOfStep, maint_valid_o[s] |-> maint_o[s] == step_q)
  end

  assign kind_o = kind_q;
  assign way_word_o = {5'b0, set_q, 8'b0, way_q, way_slice_q};
  assign start_line_o = start_line_q;
  assign end_line_o = end_line_q;
  assign busy_o = busy_q;
  assign done_o = done_q;
  assign error_o = error_q;

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  `SMN_ASSERT(StartOnlyWhenIdle, start |-> !busy_q)
  `SMN_ASSERT(StepKindDefined, step_valid_q |-> step_q.kind != maint_kind_e'(2'd3))
  `SMN_ASSERT(StepSliceBuilt, step_valid_q |-> 32'(step_slice_q) < NUM_SLICES)
  `SMN_ASSERT(StepSetBuilt, step_valid_q |-> 32'(step_q.set) < SETS)
  `SMN_ASSERT(StepsOnlyWhenBusy, step_valid_q |-> busy_q)
  `SMN_ASSERT(ValidOfStepSlice, maint_valid_o == (step_valid_q ? slice_onehot(step_slice_q) : '0))
  `SMN_ASSERT(DoneOnlyWhenTaken, outstanding_q >= OutstandingW'(done_count))
  `SMN_ASSERT(OutstandingFits, outstanding_q != '1)
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_check
    `SMN_ASSERT_KNOWN(ReadyKnown, maint_ready_i[s])
    `SMN_ASSERT_KNOWN(DoneKnown, maint_done_i[s].valid)
  end
  `SMN_COVER(RangeWaits, step_valid_q && !taken)

endmodule
