// Proof harness of smn_router_rdat: three slices and three agents, with the late joiner

// Every slice keeps a count of the lines it holds for each agent, takes at most one new line a
// cycle, registers a grant at its edge and pops the line there. It drives the pending bit of the
// count it will hold after this cycle's pop and arrival, and the router registers that bit, so
// the register holds the count's own bit and still shows a granted line in the cycle after its
// grant. Beat 0 leaves two cycles after the grant and beat 1 right behind it, unless the line is
// a single beat. The agents take RDAT with a free ready. The unit's own assertions are written
// again here, on its internal signals, because the proof front end drops them.
module smn_router_rdat_formal
  import smn_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 3,
    parameter int unsigned NUM_AGENTS = 3,
    // Cycles a line may wait with room before the cycle of its grant
    parameter int unsigned WAIT_BOUND = 8,
    localparam int unsigned OutDepth = 6,
    localparam int unsigned ColW = $clog2(NUM_AGENTS)
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [NUM_SLICES-1:0]           arrive_i,
    input logic [NUM_SLICES-1:0][ColW-1:0] arrive_agent_i,
    input logic [NUM_SLICES-1:0]           single_i,
    input logic [NUM_AGENTS-1:0]           rdat_ready_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      assume (!arrive_i[s] || 32'(arrive_agent_i[s]) < NUM_AGENTS);
    end
  end

  // Slices
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0][1:0] lines_q, lines_d;
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] pending, pending_next;
  grant_t [NUM_SLICES-1:0] grant, grant_q;
  logic [NUM_SLICES-1:0] beat0_q, beat1_q, beat0_single_q;
  agent_id_t [NUM_SLICES-1:0] beat0_agent_q, beat1_agent_q;
  logic [NUM_SLICES-1:0] slice_valid;
  slice_rdat_t [NUM_SLICES-1:0] slice_rdat;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        lines_d[s][a] = lines_q[s][a] - 2'(grant_q[s].valid && 32'(grant_q[s].agent) == a)
            + 2'(arrive_i[s] && 32'(arrive_agent_i[s]) == a);
        pending[s][a] = lines_q[s][a] != '0;
        pending_next[s][a] = lines_d[s][a] != '0;
        if (rst_ni && arrive_i[s] && 32'(arrive_agent_i[s]) == a) begin
          assume (lines_q[s][a] != 2'd3);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lines_q        <= '0;
      grant_q        <= '0;
      beat0_q        <= '0;
      beat1_q        <= '0;
      beat0_single_q <= '0;
      beat0_agent_q  <= '0;
      beat1_agent_q  <= '0;
    end else begin
      grant_q <= grant;
      lines_q <= lines_d;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        beat0_q[s]        <= grant_q[s].valid;
        beat0_agent_q[s]  <= grant_q[s].agent;
        beat0_single_q[s] <= single_i[s];
        beat1_q[s]        <= beat0_q[s] && !beat0_single_q[s];
        beat1_agent_q[s]  <= beat0_agent_q[s];
      end
    end
  end

  always_comb begin
    slice_rdat = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_valid[s] = beat0_q[s] || beat1_q[s];
      slice_rdat[s].agent = beat1_q[s] ? beat1_agent_q[s] : beat0_agent_q[s];
      slice_rdat[s].rdat.beat = beat1_q[s];
      slice_rdat[s].rdat.last = beat1_q[s] || beat0_single_q[s];
    end
  end

  logic  [NUM_AGENTS-1:0] rdat_valid;
  rdat_t [NUM_AGENTS-1:0] rdat;

  smn_router_rdat #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_AGENTS(NUM_AGENTS)
  ) u_rdat (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pending_i    (pending_next),
      .grant_o      (grant),
      .slice_valid_i(slice_valid),
      .slice_rdat_i (slice_rdat),
      .rdat_valid_o (rdat_valid),
      .rdat_o       (rdat),
      .rdat_ready_i (rdat_ready_i)
  );

  // Grants by slice and agent
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] granted, granted_q;
  logic [NUM_AGENTS-1:0] agent_granted, agent_granted_q;
  logic [NUM_AGENTS-1:0][1:0] agent_grants;

  always_comb begin
    agent_granted = '0;
    agent_grants  = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        granted[s][a] = grant[s].valid && 32'(grant[s].agent) == a;
        agent_granted[a] |= granted[s][a];
        agent_grants[a] += 2'(granted[s][a]);
      end
    end
  end

  // Places an agent's FIFO has given away: two at a grant, one back at every beat taken, and
  // one back when a single beat arrives
  logic [NUM_AGENTS-1:0][3:0] taken_q;
  logic [NUM_AGENTS-1:0] single_in, room;

  always_comb begin
    single_in = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        if (beat0_q[s] && beat0_single_q[s] && 32'(beat0_agent_q[s]) == a) single_in[a] = 1'b1;
      end
    end
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      room[a] = 32'(taken_q[a]) + 2 <= OutDepth;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q         <= '0;
      granted_q       <= '0;
      agent_granted_q <= '0;
    end else begin
      granted_q       <= granted;
      agent_granted_q <= agent_granted;
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        taken_q[a] <= taken_q[a] + (agent_granted[a] ? 4'd2 : 4'd0)
            - 4'(rdat_valid[a] && rdat_ready_i[a]) - 4'(single_in[a]);
      end
    end
  end

  // Lines a slice holds for an agent that no grant has answered yet
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] waiting;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        waiting[s][a] = lines_q[s][a] > 2'(granted_q[s][a]);
      end
    end
  end

  // Grants: one line of a slice, and one of an agent, in the slice's grant register at a time
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    SliceGrantApart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !grant[s].valid || !grant_q[s].valid);
    SliceBeatsApart :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !beat0_q[s] || !beat1_q[s]);
    GrantNamesAgent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant[s].valid || 32'(grant[s].agent) < NUM_AGENTS);
  end

  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent
    AgentOneGrant :
    assert property (@(posedge clk_i) disable iff (!rst_ni) agent_grants[a] <= 2'd1);
    AgentGrantApart :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !agent_granted[a] || !agent_granted_q[a]);
    GrantHasRoom :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !agent_granted[a] || room[a]);
  end

  // Every grant answers a line that waits, and a line that waits with room is granted after at
  // most WAIT_BOUND cycles of waiting
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0][3:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
          if (waiting[s][a] && !granted[s][a] && room[a] && wait_q[s][a] != 4'hf) begin
            wait_q[s][a] <= wait_q[s][a] + 1'b1;
          end else begin
            wait_q[s][a] <= '0;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_line
    for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent
      GrantAnswersLine :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !granted[s][a] || waiting[s][a]);
      WaitBounded :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(wait_q[s][a]) <= WAIT_BOUND);
    end
  end

  // Frames, seen from the allocator: a joiner never takes a slice or an agent that had a line
  // waiting at the start of the frame it joined
  logic first;
  logic [NUM_SLICES-1:0] slice_waited_q;
  logic [NUM_AGENTS-1:0] agent_waited_q;
  logic [NUM_SLICES-1:0] join_grant_q;
  logic [NUM_SLICES-1:0][ColW-1:0] join_col_q;
  logic second_q;

  assign first = u_rdat.wavefront_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_waited_q <= '0;
      agent_waited_q <= '0;
      join_grant_q   <= '0;
      join_col_q     <= '0;
      second_q       <= 1'b0;
    end else begin
      join_grant_q <= u_rdat.join_grant;
      join_col_q   <= u_rdat.join_col;
      second_q     <= !first;
      if (first) begin
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          slice_waited_q[s] <= |waiting[s];
        end
        for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
          agent_waited_q[a] <= 1'b0;
          for (int unsigned s = 0; s < NUM_SLICES; s++) begin
            if (waiting[s][a]) agent_waited_q[a] <= 1'b1;
          end
        end
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_join
    for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent
      JoinerKeepsClear :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(first && second_q && granted[s][a]) || (!slice_waited_q[s] && !agent_waited_q[a]));
    end
  end

  // The unit's assertions on the joiner and the grant stage
  logic [NUM_SLICES-1:0] slice_grant;
  logic [NUM_AGENTS-1:0] join_agent, grant_dest;

  assign slice_grant = u_rdat.slice_grant;
  assign join_agent  = u_rdat.join_agent;
  assign grant_dest  = u_rdat.grant_dest;

  FirstCycleOnlyJoiners :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !first || slice_grant == u_rdat.join_slice_q);
  JoinSliceApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (u_rdat.join_grant & slice_grant) == '0);
  JoinAgentApart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (join_agent & grant_dest) == '0);
  JoinOneAgentEach :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      join_agent
  ) == $countones(
      u_rdat.join_grant
  ));
  JoinOnlyInSecond :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !first || u_rdat.join_grant == '0);

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_stage
    JoinIssued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !first || slice_grant[s] == (second_q && join_grant_q[s]));
    JoinColumnIssued :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(first && slice_grant[s]) || u_rdat.slice_grant_col[s] == join_col_q[s]);
    GrantRequested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(!first && slice_grant[s]) || u_rdat.request[s][u_rdat.slice_grant_col[s]]);
    GrantPending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !slice_grant[s] || pending[s][u_rdat.slice_grant_col[s]]);
  end

  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_stream
    NoGrantWhileStreaming :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_rdat.dest_granted[a] || u_rdat.stream_q[a] != 2'd1);
    NoGrantBeforeStream :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !grant_dest[a] || !u_rdat.dest_granted[a]);
    GrantOneSource :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        u_rdat.grant_source[a]
    ) <= 1);
    LineRoomTracks :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_rdat.line_room_q[a] == room[a]);
  end

`ifdef COVER_JOIN
  // The cover task must reach a joiner's grant, a joiner that loses the pick and is then left out
  // of the next frame, and a line that waits the whole bound
  logic [NUM_SLICES-1:0][NUM_AGENTS-1:0] join_lost_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_lost_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
          join_lost_q[s][a] <= u_rdat.join_request[s][a]
              && !(u_rdat.join_grant[s] && 32'(u_rdat.join_col[s]) == a);
        end
      end
    end
  end

  logic loser_left_out;

  always_comb begin
    loser_left_out = 1'b0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
        if (join_lost_q[s][a] && waiting[s][a] && room[a]
            && (u_rdat.join_slice_q[s] || u_rdat.join_agent_q[a])) begin
          loser_left_out = 1'b1;
        end
      end
    end
  end

  JoinLoserLeftOut :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first && loser_left_out);
  JoinGranted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) first && second_q && |slice_grant);
  JoinLost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      u_rdat.join_request
  ) > $countones(
      u_rdat.join_grant
  ));
  LongestWait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) wait_q[1][1] == 4'(WAIT_BOUND));
`endif

endmodule
