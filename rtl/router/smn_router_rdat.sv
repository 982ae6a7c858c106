// RDAT network: slice response queues to the agents
//
// A line holds its slice and its agent for two cycles, so grants are made in
// frames of two cycles by a wavefront allocator, which finds a maximal
// matching between pending slices and agents with room for a whole line. Two
// frames never overlap, so no slice or agent is granted while it still
// streams. The slice registers the grant at its edge and sends beat 0 two
// cycles after the grant and beat 1 right behind it, and both beats go into
// the agent's output FIFO as they arrive. A line that turns pending in the
// second cycle of a frame, in a slice and for an agent that had nothing
// pending at the frame's start, joins late: it is picked in that cycle and
// granted in the next, which the next frame then leaves to it.

`include "smn_assert.svh"

module smn_router_rdat
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned NUM_AGENTS = NumAgents,
    // A line's places are taken at its grant, two cycles before beat 0
    // arrives, and five places would leave an agent at full rate idle
    // every other frame
    localparam int unsigned OutDepth = 6,
    localparam int unsigned RoomW = $clog2(OutDepth + 1),
    localparam int unsigned ColW = $clog2(NUM_AGENTS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Slices
    input  logic        [NUM_SLICES-1:0][NUM_AGENTS-1:0] pending_i,
    output grant_t      [NUM_SLICES-1:0]                 grant_o,
    input  logic        [NUM_SLICES-1:0]                 slice_valid_i,
    input  slice_rdat_t [NUM_SLICES-1:0]                 slice_rdat_i,

    // Agents
    output logic  [NUM_AGENTS-1:0] rdat_valid_o,
    output rdat_t [NUM_AGENTS-1:0] rdat_o,
    input  logic  [NUM_AGENTS-1:0] rdat_ready_i
);

  typedef enum logic [1:0] {
    StreamIdle  = 2'd0,
    StreamBeat0 = 2'd1,
    StreamBeat1 = 2'd2
  } stream_e;

  // The slices' pending bits are registered here before any logic. Each
  // slice sends what its own pending flop will hold in the next cycle, so
  // pending_q shows the lines that the slice holds in this cycle.
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_i;
    end
  end

  logic [NUM_AGENTS-1:0][RoomW-1:0] room_q, room_d;
  logic [NUM_AGENTS-1:0] line_room_d;
  logic [NUM_AGENTS-1:0] dest_pop;
  logic [NUM_AGENTS-1:0] short_line;

  localparam int unsigned BodyDepth = OutDepth - 1;
  localparam int unsigned BodyW = $clog2(BodyDepth);
  localparam int unsigned BodyCountW = $clog2(BodyDepth + 1);

  function automatic logic [BodyW-1:0] next_body(logic [BodyW-1:0] slot);
    return (slot == BodyW'(BodyDepth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Requests: a whole line must fit in the agent's FIFO. The compare is
  // registered because the first wavefront stage needs all of its cycle.
  logic [NUM_AGENTS-1:0] line_room_q;
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] request;
  logic [NUM_SLICES-1:0] slice_grant;
  logic [NUM_SLICES-1:0][ColW-1:0] slice_grant_col;
  logic wavefront_first;

  // The slice's pending bit still shows a granted line in the cycle after the
  // grant, because its grant register delays the pop. That slice and agent
  // are left out of the frame that starts in that cycle. A late joiner's
  // slice and agent are left out of it altogether, because the joiner's
  // grant is issued in its first cycle.
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] just_granted_q;
  logic [NUM_SLICES-1:0] join_slice_q;
  logic [NUM_AGENTS-1:0] join_agent_q;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_request
    for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent
      assign request[s][a] = pending_q[s][a] && line_room_q[a] && !just_granted_q[s][a]
          && !join_slice_q[s] && !join_agent_q[a];
    end
  end

  // Late joiners. Only a slice and an agent that nobody waited on at the
  // frame's start may join, so a joiner never takes what the frame could
  // grant and never passes a line that waits. Among joiners the lowest agent
  // of each slice, then the lowest slice of each agent wins. The others take
  // part in the next frame, or in the one after when they share a slice or
  // an agent with a winner, which the next frame leaves out.
  logic [NUM_SLICES-1:0] slice_waited_q;
  logic [NUM_AGENTS-1:0] agent_waited_q;
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] join_request, join_pick;
  logic [NUM_AGENTS-1:0][NUM_SLICES-1:0] join_offer, join_win;
  logic [NUM_AGENTS-1:0][NUM_SLICES-1:0] pending_by_agent;
  logic [NUM_SLICES-1:0] join_grant;
  logic [NUM_SLICES-1:0][ColW-1:0] join_col;
  logic [NUM_AGENTS-1:0] join_agent;

  // Bit i is set when any bit below i is set
  function automatic logic [NUM_AGENTS-1:0] agents_below(logic [NUM_AGENTS-1:0] bits);
    logic [NUM_AGENTS-1:0] prefix;
    prefix = bits << 1;
    for (int unsigned shift = 1; shift < NUM_AGENTS; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  function automatic logic [NUM_SLICES-1:0] slices_below(logic [NUM_SLICES-1:0] bits);
    logic [NUM_SLICES-1:0] prefix;
    prefix = bits << 1;
    for (int unsigned shift = 1; shift < NUM_SLICES; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    return prefix;
  endfunction

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        join_request[s][a] = !wavefront_first && pending_q[s][a] && line_room_q[a]
            && !slice_waited_q[s] && !agent_waited_q[a];
      end
      join_pick[s] = join_request[s] & ~agents_below(join_request[s]);
    end

    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        join_offer[a][s] = join_pick[s][a];
      end
      join_win[a] = join_offer[a] & ~slices_below(join_offer[a]);
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        pending_by_agent[a][s] = pending_q[s][a];
      end
      join_agent[a] = |join_offer[a];
    end

    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      join_grant[s] = 1'b0;
      join_col[s]   = '0;
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        join_grant[s] |= join_win[a][s];
        join_col[s] |= join_pick[s][a] ? ColW'(a) : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_waited_q <= '0;
      agent_waited_q <= '0;
      join_slice_q   <= '0;
      join_agent_q   <= '0;
    end else begin
      join_slice_q <= join_grant;
      join_agent_q <= join_agent;
      if (wavefront_first) begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          slice_waited_q[s] <= |pending_q[s];
        end
        for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
          agent_waited_q[a] <= |pending_by_agent[a];
        end
      end
    end
  end

  smn_router_wavefront #(
      .ROWS(NUM_SLICES),
      .COLS(NUM_AGENTS)
  ) u_wavefront (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (request),
      .join_grant_i(join_grant),
      .join_col_i  (join_col),
      .first_o     (wavefront_first),
      .grant_o     (slice_grant),
      .grant_col_o (slice_grant_col)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_grant
    assign grant_o[s].valid = slice_grant[s];
    assign grant_o[s].agent = agent_id_t'(slice_grant_col[s]);
  end

  // Per agent: which slice was granted, and a cycle later the stream that
  // this grant starts
  logic [NUM_AGENTS-1:0] grant_dest;
  logic [NUM_AGENTS-1:0][NUM_SLICES-1:0] grant_source;
  logic [NUM_AGENTS-1:0] dest_granted;
  logic [NUM_AGENTS-1:0][NUM_SLICES-1:0] dest_source;

  always_comb begin
    grant_dest   = '0;
    grant_source = '0;
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        grant_source[a][s] = slice_grant[s] && (slice_grant_col[s] == ColW'(a));
        grant_dest[a] |= grant_source[a][s];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_granted   <= '0;
      dest_source    <= '0;
      just_granted_q <= '0;
    end else begin
      dest_granted <= grant_dest;
      dest_source  <= grant_source;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
          just_granted_q[s][a] <= grant_source[a][s];
        end
      end
    end
  end

  // Streams into the agent FIFOs
  stream_e [NUM_AGENTS-1:0] stream_q, stream_d;
  logic [NUM_AGENTS-1:0][NUM_SLICES-1:0] source_q;

  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_dest
    rdat_t arriving;
    logic arriving_valid;
    agent_id_t arriving_agent;
    logic push;
    logic fifo_empty;
    logic [RoomW-1:0] fifo_count;

    always_comb begin
      arriving = '0;
      arriving_agent = '0;
      arriving_valid = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        arriving |= source_q[a][s] ? slice_rdat_i[s].rdat : '0;
        arriving_agent |= source_q[a][s] ? slice_rdat_i[s].agent : '0;
        arriving_valid |= source_q[a][s] && slice_valid_i[s];
      end
    end

    assign push = (stream_q[a] != StreamIdle) && arriving_valid;

    // An atomic sends one beat marked last, which frees the second place.
    // Beat 0 always comes in the first cycle of a stream (BeatArrives), so
    // the late valid is left out here. It moves the FIFO's pointer and
    // counts and loads the head's valid.
    assign short_line[a] = (stream_q[a] == StreamBeat0) && arriving.last;

    always_comb begin
      stream_d[a] = stream_q[a];
      case (stream_q[a])
        StreamBeat0: stream_d[a] = short_line[a] ? StreamIdle : StreamBeat1;
        StreamBeat1: stream_d[a] = StreamIdle;
        default: stream_d[a] = StreamIdle;
      endcase
      if (dest_granted[a]) begin
        stream_d[a] = StreamBeat0;
      end
    end

    // The short line comes late from the slice, so the room and its compare
    // are formed for both of its values and it only selects
    logic [RoomW-1:0] room_long, room_short;

    assign room_long = room_q[a] - (grant_dest[a] ? RoomW'(BeatsPerLine) : '0)
        + RoomW'(dest_pop[a]);
    assign room_short = room_long + 1'b1;
    assign room_d[a] = short_line[a] ? room_short : room_long;
    assign line_room_d[a] = short_line[a] ? (room_short >= RoomW'(BeatsPerLine))
        : (room_long >= RoomW'(BeatsPerLine));

    // Output FIFO. The oldest beat sits in a head register of its own, so
    // rdat_o leaves flops, and the beats behind it wait in a body one place
    // shorter. The beat on the source's lane is written into the body's
    // tail slot in every cycle of a stream, and the late valid only moves
    // the body's pointer and count. Room is taken at the grant, so that
    // slot is free while the stream lasts and holds nothing that is read.
    // A beat that finds the body empty and the head free or leaving goes
    // straight to the head.
    rdat_t head_q, body_head;
    rdat_t [BodyDepth-1:0] body_q;
    logic head_valid_q, head_load;
    logic [BodyW-1:0] body_read_q, body_write_q;
    logic [BodyCountW-1:0] body_count_q;
    logic body_empty, body_push, body_pop;

    assign body_empty = (body_count_q == '0);
    assign head_load  = !head_valid_q || dest_pop[a];
    assign body_pop   = head_load && !body_empty;
    assign body_push  = push && !(head_load && body_empty);

    always_ff @(posedge clk_i) begin
      if (stream_q[a] != StreamIdle) begin
        body_q[body_write_q] <= arriving;
      end
    end

    // The pointers never pass BodyDepth - 1, and the loop keeps the read of
    // the unused codes defined
    always_comb begin
      body_head = body_q[0];
      for (int unsigned slot = 1; slot < BodyDepth; slot++) begin
        if (body_read_q == BodyW'(slot)) begin
          body_head = body_q[slot];
        end
      end
    end

    // Data needs no reset, it is only read behind head_valid_q
    always_ff @(posedge clk_i) begin
      if (head_load) begin
        head_q <= body_empty ? arriving : body_head;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q <= 1'b0;
        body_read_q  <= '0;
        body_write_q <= '0;
        body_count_q <= '0;
      end else begin
        if (head_load) begin
          head_valid_q <= !body_empty || push;
        end
        if (body_push) begin
          body_write_q <= next_body(body_write_q);
        end
        if (body_pop) begin
          body_read_q <= next_body(body_read_q);
        end
        body_count_q <= body_count_q + BodyCountW'(body_push) - BodyCountW'(body_pop);
      end
    end

    assign rdat_o[a] = head_q;
    assign fifo_count = RoomW'(body_count_q) + RoomW'(head_valid_q);
    assign fifo_empty = !head_valid_q;

    assign rdat_valid_o[a] = !fifo_empty;
    assign dest_pop[a] = rdat_valid_o[a] && rdat_ready_i[a];

    // A line streams on consecutive cycles, beat 0 first
    `SMN_ASSERT(BeatArrives, stream_q[a] != StreamIdle |-> arriving_valid)
    `SMN_ASSERT(BeatForThisAgent, push |-> arriving_agent == agent_id_t'(a))
    `SMN_ASSERT(BeatOrder, push |-> arriving.beat == (stream_q[a] == StreamBeat1))
    `SMN_ASSERT(LastOnBeat1, push && stream_q[a] == StreamBeat1 |-> arriving.last)
    `SMN_ASSERT(NoGrantWhileStreaming, dest_granted[a] |-> stream_q[a] != StreamBeat0)
    `SMN_ASSERT(TailSlotFree, stream_q[a] != StreamIdle |-> 32'(body_count_q) < BodyDepth)
    `SMN_ASSERT(HeadBeforeBody, !head_valid_q |-> body_empty)
    `SMN_ASSERT(RoomAccounted,
                (32'(room_q[a]) + 32'(fifo_count) + (dest_granted[a] ? 32'(2) : 32'(0))
                 + ((stream_q[a] == StreamBeat0) ? 32'(2) : (stream_q[a] == StreamBeat1) ? 32'(1) : 32'(0)))
                    == OutDepth)
`ifndef SYNTHESIS
    // Body slots that hold a pushed beat. A slot written in a stream without
    // a push must never reach the head.
    logic [BodyDepth-1:0] body_pushed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        body_pushed_q <= '0;
      end else begin
        if (body_pop) begin
          body_pushed_q[body_read_q] <= 1'b0;
        end
        if (body_push) begin
          body_pushed_q[body_write_q] <= 1'b1;
        end
      end
    end

    `SMN_ASSERT(BodyReadOnlyPushed, body_pop |-> body_pushed_q[body_read_q])
    `SMN_ASSERT(BodyPushedMatchesCount, $countones(body_pushed_q) == 32'(body_count_q))
`endif
    `SMN_ASSERT(OutStable, rdat_valid_o[a] && !rdat_ready_i[a] |=> $stable(rdat_o[a]))
    `SMN_ASSERT(OutHeld, rdat_valid_o[a] && !rdat_ready_i[a] |=> rdat_valid_o[a])
    `SMN_ASSERT(GrantOneSource, $onehot0(grant_source[a]))
    `SMN_ASSERT(NoGrantBeforeStream, grant_dest[a] |-> !dest_granted[a])
    `SMN_ASSERT(LineRoomTracks, line_room_q[a] == (room_q[a] >= RoomW'(BeatsPerLine)))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q    <= {NUM_AGENTS{StreamIdle}};
      source_q    <= '0;
      room_q      <= {NUM_AGENTS{RoomW'(OutDepth)}};
      line_room_q <= '1;
    end else begin
      stream_q <= stream_d;
      room_q <= room_d;
      line_room_q <= line_room_d;
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        if (dest_granted[a]) begin
          source_q[a] <= dest_source[a];
        end
      end
    end
  end

  // Slice side checks
  logic [NUM_SLICES-1:0] streaming;

  always_comb begin
    streaming = '0;
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      streaming |= (stream_q[a] != StreamIdle) ? source_q[a] : '0;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_check
    `SMN_ASSERT(GrantPending, grant_o[s].valid |-> pending_q[s][slice_grant_col[s]])
    `SMN_ASSERT(SendOnlyWhenGranted, slice_valid_i[s] |-> streaming[s])
    `SMN_ASSERT_VALID_KNOWN(SliceDataKnown, slice_valid_i[s], slice_rdat_i[s])
  end

  // In a first cycle only the joiners picked in the cycle before are granted,
  // and a joiner never shares its slice or agent with the frame's grants
  `SMN_ASSERT(FirstCycleOnlyJoiners, wavefront_first |-> slice_grant == join_slice_q)
  `SMN_ASSERT(JoinSliceApart, (join_grant & slice_grant) == '0)
  `SMN_ASSERT(JoinAgentApart, (join_agent & grant_dest) == '0)
  `SMN_ASSERT(JoinOneAgentEach, $countones(join_agent) == $countones(join_grant))

endmodule
