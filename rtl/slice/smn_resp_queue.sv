// Response queue of the data array: line slots in one RAM, read out by destination

// Slots are reserved by credit when a read or responding write is accepted, allocated when its bank
// operation starts, and linked onto their agent's list when beat 0 is written. Each agent's list is
// a FIFO, and an agent that is slow to take its lines does not hold up the others. The router's
// grant is registered at the slice's edge and streams the head line of one agent, beat 0 two cycles
// after the grant and beat 1 right after it, or only beat 0 for an atomic. To win back the cycle of
// that register, an agent is pending from the cycle in which its line's beat 0 is written, one
// cycle before the line is on its list. That pending bit is the router's own register, so the port
// carries its next value, a cycle ahead. We also count each agent's lines from the admission of its
// request and report the room below AGENT_LINES, so that an agent that stops taking its data holds
// at most AGENT_LINES of the queue.

`include "smn_assert.svh"

module smn_resp_queue
  import smn_pkg::*;
  import smn_slice_pkg::*;
#(
    parameter int unsigned LINES = 48,
    parameter int unsigned AGENT_LINES = 8,
    parameter int unsigned TRACKERS = 48,
    parameter int unsigned SLICE_INDEX = 0,
    localparam int unsigned SlotW = $clog2(LINES),
    localparam int unsigned CreditW = $clog2(LINES + 1),
    localparam int unsigned RoomW = $clog2(AGENT_LINES + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Credits: a hit, a tracker read and a responding write may each take one a cycle
    input  logic        [        2:0] reserve_valid_i,
    input  agent_id_t   [        2:0] reserve_agent_i,
    input  tracker_id_t [        2:0] reserve_tracker_i,
    output logic        [CreditW-1:0] credit_o,

    // A request that may return data counts a line for its agent from its admission
    input  logic                                   admit_valid_i,
    input  tracker_id_t                            admit_tracker_i,
    input  agent_id_t                              admit_agent_i,
    input  logic                                   retire_valid_i,
    input  tracker_id_t                            retire_tracker_i,
    output agent_vec_t                             agent_full_o,
    output logic        [NumAgents-1:0][RoomW-1:0] agent_room_o,

    // Slot allocation when a bank operation starts
    input  logic                     alloc_i,
    input  rdat_header_t             alloc_header_i,
    output logic         [SlotW-1:0] alloc_slot_o,

    // Beats from the sink stage
    input logic                     write_valid_i,
    input logic         [SlotW-1:0] write_slot_i,
    input logic                     write_beat_i,
    input beat_t                    write_data_i,
    input logic                     write_error_i,
    input rdat_header_t             write_header_i,

    // Beat 0 of a line will be written in the next cycle
    input logic      announce_valid_i,
    input agent_id_t announce_agent_i,

    // Beat 0 of a tracker's line is in its agent's list, which starts the CompAck wait
    output logic         queued_valid_o,
    output rdat_header_t queued_o,

    // Toward the router
    output agent_vec_t  rdat_pending_o,
    input  grant_t      rdat_grant_i,
    output logic        rdat_valid_o,
    output slice_rdat_t rdat_o
);

  localparam int unsigned RowW = SlotW + 1;
  localparam int unsigned ErrW = $bits(resp_err_e);
  localparam int unsigned RowDataW = BeatW + ErrW;
  localparam logic [LINES-1:0] OneSlot = LINES'(1'b1);

  // Slot state
  logic [LINES-1:0] free_q, free_d;
  logic [LINES-1:0] alloc_onehot;
  logic [LINES-1:0] release_onehot;
  logic             slot_available;
  logic [CreditW-1:0] credit_q, credit_d;

  // Per-agent lists
  logic [NumAgents-1:0][SlotW-1:0] head_q, head_d;
  logic [NumAgents-1:0][SlotW-1:0] tail_q, tail_d;
  logic [NumAgents-1:0] nonempty_q, nonempty_d;
  logic         [   LINES-1:0][SlotW-1:0] next_q;
  rdat_header_t [   LINES-1:0]            header_q;

  // Streaming
  logic                                   out_valid_q;
  logic                                   out_beat_q;
  logic                                   out_last_q;
  logic         [   SlotW-1:0]            out_slot_q;
  // The protocol error flag travels with the beat in the RAM instead
  /* verilator lint_off UNUSEDSIGNAL */
  rdat_header_t                           out_header_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   grant_valid;
  logic         [   SlotW-1:0]            grant_slot;
  logic                                   link_valid;
  agent_id_t                              link_agent;
  logic                                   link_nonempty;
  logic         [   SlotW-1:0]            link_tail;

  // Storage
  logic                                   ram_re;
  logic         [    RowW-1:0]            ram_raddr;
  logic         [RowDataW-1:0]            ram_rdata;

  // Grant edge register
  grant_t                                 grant_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else begin
      grant_q <= rdat_grant_i;
    end
  end

  assign grant_valid = grant_q.valid;
  assign link_valid = write_valid_i && !write_beat_i;
  assign link_agent = write_header_i.agent;

  assign queued_valid_o = link_valid && !write_header_i.handle.snoop;
  assign queued_o = write_header_i;

  // Agent-indexed reads; an agent number past the last reads as zero
  always_comb begin
    grant_slot = '0;
    link_tail = '0;
    link_nonempty = 1'b0;
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      if (grant_q.agent == AgentW'(agent)) begin
        grant_slot = head_q[agent];
      end
      if (link_agent == AgentW'(agent)) begin
        link_tail = tail_q[agent];
        link_nonempty = nonempty_q[agent];
      end
    end
  end

  // Slot-indexed reads at the grant; a slot number past the last reads as zero
  logic         [SlotW-1:0] grant_next;
  rdat_header_t             grant_header;

  always_comb begin
    grant_next   = '0;
    grant_header = '0;
    for (int unsigned slot = 0; slot < LINES; slot++) begin
      if (grant_slot == SlotW'(slot)) begin
        grant_next   = next_q[slot];
        grant_header = header_q[slot];
      end
    end
  end

  // Slot allocation
  smn_lowest_one #(
      .N(LINES)
  ) u_free_slot (
      .in_i    (free_q),
      .onehot_o(alloc_onehot),
      .index_o (alloc_slot_o),
      .valid_o (slot_available)
  );

  // A slot is free again once beat 1 has been read out
  assign release_onehot = (out_valid_q && !out_beat_q) ? (OneSlot << out_slot_q) : '0;

  always_comb begin
    free_d = free_q;
    if (alloc_i) begin
      free_d &= ~alloc_onehot;
    end
    free_d |= release_onehot;
  end

  logic [1:0] reserve_count;

  assign reserve_count = 2'(reserve_valid_i[0]) + 2'(reserve_valid_i[1]) + 2'(reserve_valid_i[2]);
  assign credit_d = credit_q - CreditW'(reserve_count) + CreditW'(|release_onehot);
  assign credit_o = credit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q   <= '1;
      credit_q <= CreditW'(LINES);
    end else begin
      free_q   <= free_d;
      credit_q <= credit_d;
    end
  end

  // Lines per agent. A request that may return data takes its agent's line when it is admitted,
  // and its reservation later uses that line rather than a new one. The line comes back when
  // it leaves the queue, or at retirement when the request never reserved it. The arbiter's
  // allowance keeps admissions within agent_room_o, so the count stays at AGENT_LINES or below
  // except for stash offers, whose target's line is taken whatever its count.
  localparam int unsigned TrackerBits = (TRACKERS > 1) ? $clog2(TRACKERS) : 1;
  localparam int unsigned AgentCountW = $clog2(LINES + TRACKERS + 1);

  logic      [TRACKERS-1:0] admitted_q;
  agent_id_t [TRACKERS-1:0] admitted_agent_q;
  logic      [TRACKERS-1:0] admitted_used;
  logic      [         2:0] reserve_new;
  logic                     retire_returns;
  agent_id_t                retire_agent;

  logic [NumAgents-1:0][AgentCountW-1:0] agent_lines_q, agent_lines_d;
  logic [NumAgents-1:0][2:0] agent_added;
  logic [NumAgents-1:0][1:0] agent_removed;

  always_comb begin
    admitted_used = '0;
    for (int unsigned source = 0; source < 3; source++) begin
      reserve_new[source] = reserve_valid_i[source];
      for (int unsigned tracker = 0; tracker < TRACKERS; tracker++) begin
        if (reserve_valid_i[source] && reserve_tracker_i[source] == TrackerIdW'(tracker) &&
            admitted_q[tracker] && !admitted_used[tracker]) begin
          admitted_used[tracker] = 1'b1;
          reserve_new[source] = 1'b0;
        end
      end
    end
  end

  // Tracker-indexed reads; a tracker number past the last reads as zero
  always_comb begin
    retire_returns = 1'b0;
    retire_agent   = '0;
    for (int unsigned tracker = 0; tracker < TRACKERS; tracker++) begin
      if (retire_tracker_i == TrackerIdW'(tracker)) begin
        retire_returns = retire_valid_i && admitted_q[tracker] && !admitted_used[tracker];
        retire_agent   = admitted_agent_q[tracker];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admitted_q <= '0;
    end else begin
      admitted_q <= admitted_q & ~admitted_used;
      if (retire_valid_i) begin
        admitted_q[retire_tracker_i[TrackerBits-1:0]] <= 1'b0;
      end
      if (admit_valid_i) begin
        admitted_q[admit_tracker_i[TrackerBits-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit_valid_i) begin
      admitted_agent_q[admit_tracker_i[TrackerBits-1:0]] <= admit_agent_i;
    end
  end

  always_comb begin
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      agent_added[agent] = 3'(admit_valid_i && admit_agent_i == AgentW'(agent));
      for (int unsigned source = 0; source < 3; source++) begin
        agent_added[agent] += 3'(reserve_new[source] && reserve_agent_i[source] == AgentW'(agent));
      end
      agent_removed[agent] =
          2'((out_valid_q && !out_beat_q) && out_header_q.agent == AgentW'(agent)) +
          2'(retire_returns && retire_agent == AgentW'(agent));
      agent_lines_d[agent] = agent_lines_q[agent] + AgentCountW'(agent_added[agent]) -
          AgentCountW'(agent_removed[agent]);
      agent_full_o[agent] = agent_lines_q[agent] >= AgentCountW'(AGENT_LINES);
      agent_room_o[agent] = agent_full_o[agent] ? '0 :
          RoomW'(AgentCountW'(AGENT_LINES) - agent_lines_q[agent]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_lines_q <= '0;
    end else begin
      agent_lines_q <= agent_lines_d;
    end
  end

  // List update, one link and one grant a cycle
  logic [NumAgents-1:0] pop, push;

  always_comb begin
    head_d = head_q;
    tail_d = tail_q;
    nonempty_d = nonempty_q;
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      pop[agent]  = grant_valid && (grant_q.agent == AgentW'(agent));
      push[agent] = link_valid && (link_agent == AgentW'(agent));
      if (pop[agent]) begin
        if (head_q[agent] == tail_q[agent]) begin
          nonempty_d[agent] = push[agent];
          head_d[agent] = write_slot_i;
        end else begin
          head_d[agent] = grant_next;
        end
      end else if (push[agent] && !nonempty_q[agent]) begin
        head_d[agent] = write_slot_i;
        nonempty_d[agent] = 1'b1;
      end
      if (push[agent]) begin
        tail_d[agent] = write_slot_i;
      end
    end
  end

  // Pending, set a cycle before the link by the announcement. The flop is kept for the checks.
  agent_vec_t pending_q;
  agent_vec_t announced;

  assign announced = announce_valid_i ? agent_vec_t'(1) << announce_agent_i : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      nonempty_q <= '0;
      pending_q <= '0;
    end else begin
      head_q <= head_d;
      tail_q <= tail_d;
      nonempty_q <= nonempty_d;
      pending_q <= nonempty_d | announced;
    end
  end

  // Links and headers are only read behind a valid list entry. The header is written from a
  // registered one-hot slot the cycle after allocation, well before beat 0 links the slot,
  // because the slot decode drives the enables of every header.
  logic         [LINES-1:0] header_write_q;
  rdat_header_t             header_in_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_write_q <= '0;
    end else begin
      header_write_q <= alloc_i ? alloc_onehot : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      header_in_q <= alloc_header_i;
    end
    for (int unsigned slot = 0; slot < LINES; slot++) begin
      if (header_write_q[slot]) begin
        header_q[slot] <= header_in_q;
      end
    end
    if (link_valid && link_nonempty) begin
      next_q[link_tail] <= write_slot_i;
    end
  end

  // Beat stream
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_beat_q  <= 1'b0;
      out_last_q  <= 1'b0;
      out_slot_q  <= '0;
    end else if (grant_valid) begin
      out_valid_q <= 1'b1;
      out_beat_q  <= 1'b0;
      out_last_q  <= grant_header.single;
      out_slot_q  <= grant_slot;
    end else if (out_valid_q && !out_beat_q && !out_header_q.single) begin
      out_beat_q <= 1'b1;
      out_last_q <= 1'b1;
    end else begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (grant_valid) begin
      out_header_q <= grant_header;
    end
  end

  assign ram_re = grant_valid || (out_valid_q && !out_beat_q && !out_header_q.single);
  assign ram_raddr = grant_valid ? {grant_slot, 1'b0} : {out_slot_q, 1'b1};

  // The beat's error code is worked out as it is written, so that rdat_o leaves from the
  // RAM's read register and the header flops with no logic behind them
  resp_err_e write_err;

  always_comb begin
    if (write_error_i) begin
      write_err = ErrData;
    end else if (write_header_i.protocol_error) begin
      write_err = ErrProtocol;
    end else begin
      write_err = ErrNone;
    end
  end

  smn_ram_1r1w #(
      .WIDTH(RowDataW),
      .DEPTH(2 * LINES)
  ) u_storage (
      .clk_i  (clk_i),
      .we_i   (write_valid_i),
      .waddr_i({write_slot_i, write_beat_i}),
      .wdata_i({write_err, write_data_i}),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // A registered grant is legal in the cycle of beat 1 but not in the cycle of beat 0, whose
  // following cycle is taken. Pending still shows a granted line in the cycle after the grant,
  // because the grant reaches the lists a cycle late, so the router leaves that slice and agent
  // out of the frame that samples it. The router registers the port before any logic, so the
  // port carries the next value of pending_q, and the router's register holds pending_q.
  assign rdat_pending_o = nonempty_d | announced;

  assign rdat_valid_o   = out_valid_q;
  always_comb begin
    rdat_o = '0;
    rdat_o.agent = out_header_q.agent;
    rdat_o.rdat.data = ram_rdata[BeatW-1:0];
    rdat_o.rdat.beat = out_beat_q;
    rdat_o.rdat.last = out_last_q;
    rdat_o.rdat.txn_id = out_header_q.txn_id;
    rdat_o.rdat.slice = slice_id_t'(SLICE_INDEX);
    rdat_o.rdat.handle = out_header_q.handle;
    rdat_o.rdat.state = out_header_q.state;
    rdat_o.rdat.err = resp_err_e'(ram_rdata[BeatW+:ErrW]);
    rdat_o.rdat.stash = out_header_q.stash;
  end

  // Assertions
  logic [CreditW:0] slots_in_use;
  always_comb begin
    slots_in_use = '0;
    for (int unsigned slot = 0; slot < LINES; slot++) begin
      slots_in_use += (CreditW + 1)'(!free_q[slot]);
    end
  end

  logic [AgentCountW+4:0] lines_of_agents;
  logic [AgentCountW+4:0] admitted_waiting;
  logic                   reserve_agents_ok;
  always_comb begin
    lines_of_agents = '0;
    for (int unsigned agent = 0; agent < NumAgents; agent++) begin
      lines_of_agents += (AgentCountW + 5)'(agent_lines_q[agent]);
    end
    admitted_waiting = '0;
    for (int unsigned tracker = 0; tracker < TRACKERS; tracker++) begin
      admitted_waiting += (AgentCountW + 5)'(admitted_q[tracker]);
    end
    reserve_agents_ok = 1'b1;
    for (int unsigned source = 0; source < 3; source++) begin
      if (reserve_valid_i[source] && 32'(reserve_agent_i[source]) >= NumAgents) begin
        reserve_agents_ok = 1'b0;
      end
    end
  end

  `SMN_ASSERT(CreditNoUnderflow, credit_q >= CreditW'(reserve_count))
  `SMN_ASSERT(
      AgentLinesAddUp,
      lines_of_agents + (AgentCountW + 5)'(credit_q) == (AgentCountW + 5)'(LINES) + admitted_waiting)
  `SMN_ASSERT(AdmitFreeTracker, admit_valid_i |-> !admitted_q[admit_tracker_i[TrackerBits-1:0]])
  `SMN_ASSERT(AdmitTrackerInRange, admit_valid_i |-> 32'(admit_tracker_i) < TRACKERS)
  `SMN_ASSERT(RetireTrackerInRange, retire_valid_i |-> 32'(retire_tracker_i) < TRACKERS)
  `SMN_ASSERT(AdmitAgentInRange, admit_valid_i |-> 32'(admit_agent_i) < NumAgents)
  `SMN_ASSERT(ReserveAgentInRange, reserve_agents_ok)
  `SMN_ASSERT(CreditNoOverflow, credit_q <= CreditW'(LINES))
  `SMN_ASSERT(SlotsWithinReservations,
              slots_in_use + (CreditW + 1)'(credit_q) <= (CreditW + 1)'(LINES))
  `SMN_ASSERT(AllocHasSlot, alloc_i |-> slot_available)
  `SMN_ASSERT(HeaderBeforeLink, link_valid |-> !header_write_q[write_slot_i])
  `SMN_ASSERT(HeaderMatchesLink, link_valid |-> header_q[write_slot_i] == write_header_i)
  `SMN_ASSERT(WriteToAllocatedSlot, write_valid_i |-> !free_q[write_slot_i])
  `SMN_ASSERT(BeatOneFollowsBeatZero,
              write_valid_i && !write_beat_i |=> write_valid_i && write_beat_i && $stable
              (write_slot_i))
  `SMN_ASSERT(GrantPending, grant_valid |-> |(nonempty_q & (agent_vec_t'(1) << grant_q.agent)))
  `SMN_ASSERT(PortGrantPending,
              rdat_grant_i.valid |-> |(pending_q & (agent_vec_t'(1) << rdat_grant_i.agent)))
  `SMN_ASSERT(AnnouncedLinkFollows, announce_valid_i |=> link_valid && link_agent == $past
                                    (announce_agent_i))
  `SMN_ASSERT(LastMatchesHeader, rdat_valid_o |-> out_last_q == (out_beat_q || out_header_q.single))
  `SMN_ASSERT(GrantNotWhileBeatZero, grant_valid |-> !(out_valid_q && !out_beat_q))
  `SMN_ASSERT(GrantAgentInRange, grant_valid |-> 32'(grant_q.agent) < NumAgents)
  `SMN_ASSERT(LinkAgentInRange, link_valid |-> 32'(link_agent) < NumAgents)
  `SMN_ASSERT(QueuedTrackerInRange, queued_valid_o |-> 32'(queued_o.handle.tracker) < TRACKERS)
  `SMN_ASSERT(StreamTwoBeats,
              rdat_valid_o && !rdat_o.rdat.last |=> rdat_valid_o && rdat_o.rdat.beat)
  `SMN_ASSERT(SingleBeatAlone,
              rdat_valid_o && !rdat_o.rdat.beat && rdat_o.rdat.last |=> !rdat_valid_o)
  `SMN_ASSERT_KNOWN(GrantKnown, rdat_grant_i.valid)
  `SMN_ASSERT_VALID_KNOWN(GrantAgentKnown, rdat_grant_i.valid, rdat_grant_i.agent)
  `SMN_ASSERT_KNOWN(PendingKnown, rdat_pending_o)
  `SMN_ASSERT_KNOWN(ValidKnown, rdat_valid_o)
  `SMN_ASSERT_VALID_KNOWN(RdatKnown, rdat_valid_o, rdat_o)
  `SMN_ASSERT_KNOWN(WriteValidKnown, write_valid_i)
  `SMN_ASSERT_KNOWN(ReserveValidKnown, reserve_valid_i)
  `SMN_ASSERT_KNOWN(AgentFullKnown, agent_full_o)
  `SMN_ASSERT_KNOWN(AdmitValidKnown, admit_valid_i)
  `SMN_ASSERT_KNOWN(RetireValidKnown, retire_valid_i)
  `SMN_COVER(ReservationUsesAdmittedLine, |admitted_used)
  `SMN_COVER(RetireReturnsLine, retire_returns)
  `SMN_COVER(BackToBackGrant, grant_valid ##2 grant_valid)

endmodule
