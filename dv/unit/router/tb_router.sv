// Router testbench: agent and slice models, ordering, credit and allowance checks,
// throughput

module tb_router;
  import smn_pkg::*;

  parameter int unsigned NUM_SLICES = 16;
  parameter int unsigned NUM_AGENTS = NumAgents;

  localparam int unsigned Cores = NUM_AGENTS - 1;

  // Ports the directed tests watch, kept on cores at every size
  localparam int unsigned LatencyAgent = (Cores > 3) ? 3 : 1;
  localparam int unsigned LatencyCore = (Cores > 5) ? 5 : Cores - 1;
  localparam int unsigned StalledCore = (Cores > 5) ? 5 : 0;

  localparam int unsigned SliceBits = $clog2(NUM_SLICES);
  localparam int unsigned RespLines = 32;
  localparam int unsigned SnoopSlots = 16;
  localparam int unsigned RspSlots = 16;

  // REQ credits of a port and entries of the router's FIFO before each slice
  localparam int unsigned ReqDepth = 32;
  localparam int unsigned SliceFifoEntries = 8;

  // Slice request side: input buffer and allowance width as the slice has them
  localparam int unsigned SliceEntries = 8;
  localparam int unsigned AllowanceW = 3;
  localparam int unsigned AllowanceMax = (1 << AllowanceW) - 1;

  // ---------------------------------------------------------------------
  // Clock, reset and test settings
  // ---------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;

  always #1 clk = ~clk;

  string test_name;
  int unsigned traffic_cycles;
  int unsigned cycle;
  int unsigned errors;

  // Traffic knobs, percent per cycle
  int unsigned req_rate, wdat_rate, srsp_rate;
  int unsigned rdat_rate, rsp_rate, snp_rate;
  int unsigned snp_withdraw_rate;
  int unsigned agent_ready_rate, slice_ready_rate;
  bit traffic_on;
  bit io_traffic;
  bit saturate_req, saturate_rdat;

  // WDAT and SRSP beats that name a slice the build does not have, percent
  // of those sent, and a cycle in which every port sends one
  int unsigned missing_rate;
  bit missing_burst;

  // A slice that makes no RDAT lines of its own, and an agent that the
  // other slices send no RDAT lines to, or -1
  int quiet_slice, quiet_agent;
  bit atomic_lines;

  // Slice tracker model: limit per agent, tracker lifetime, issue rate
  int unsigned tracker_limit;
  int unsigned hold_min, hold_max;
  int unsigned issue_rate;

  // One agent may be stalled: it sends only to the focus slice, whenever it
  // holds a credit, and its trackers there never retire. Other agents aim
  // focus_percent of their requests at the focus slice.
  int stalled_agent;
  int unsigned focus_slice;
  int unsigned focus_percent;

  // A slice whose REQ ready stays low, or -1
  int blocked_slice;

  task automatic fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("TEST %s FAIL (too many errors)", test_name);
      $fatal(1, "too many errors");
    end
  endtask

  function automatic bit chance(int unsigned percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // ---------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------

  logic         [NUM_AGENTS-1:0]                                 req_valid;
  req_t         [NUM_AGENTS-1:0]                                 req;
  logic         [NUM_AGENTS-1:0]                                 req_credit;
  logic         [NUM_AGENTS-1:0]                                 wdat_valid;
  wdat_t        [NUM_AGENTS-1:0]                                 wdat;
  logic         [NUM_AGENTS-1:0]                                 wdat_credit;
  logic         [     Cores-1:0]                                 srsp_valid;
  srsp_t        [     Cores-1:0]                                 srsp;
  logic         [     Cores-1:0]                                 srsp_credit;
  logic         [NUM_AGENTS-1:0]                                 rdat_valid;
  rdat_t        [NUM_AGENTS-1:0]                                 rdat;
  logic         [NUM_AGENTS-1:0]                                 rdat_ready;
  logic         [NUM_AGENTS-1:0]                                 rsp_valid;
  rsp_t         [NUM_AGENTS-1:0]                                 rsp;
  logic         [NUM_AGENTS-1:0]                                 rsp_ready;
  logic         [     Cores-1:0]                                 snp_valid;
  snp_t         [     Cores-1:0]                                 snp;
  logic         [     Cores-1:0]                                 snp_ready;

  logic         [NUM_SLICES-1:0]                                 slice_req_valid;
  slice_req_t   [NUM_SLICES-1:0]                                 slice_req;
  logic         [NUM_SLICES-1:0]                                 slice_req_ready;
  logic         [NUM_SLICES-1:0][NUM_AGENTS-1:0][AllowanceW-1:0] slice_req_allowance;
  logic         [NUM_SLICES-1:0]                                 slice_wdat_valid;
  slice_wdat_t  [NUM_SLICES-1:0]                                 slice_wdat;
  logic         [NUM_SLICES-1:0]                                 slice_wdat_ready;
  logic         [NUM_SLICES-1:0]                                 slice_srsp_valid;
  slice_srsp_t  [NUM_SLICES-1:0]                                 slice_srsp;
  logic         [NUM_SLICES-1:0]                                 slice_srsp_ready;
  logic         [NUM_SLICES-1:0][NUM_AGENTS-1:0]                 slice_rdat_pending;
  grant_t       [NUM_SLICES-1:0]                                 slice_rdat_grant;
  logic         [NUM_SLICES-1:0]                                 slice_rdat_valid;
  slice_rdat_t  [NUM_SLICES-1:0]                                 slice_rdat;
  logic         [NUM_SLICES-1:0][NUM_AGENTS-1:0]                 slice_rsp_pending;
  grant_t       [NUM_SLICES-1:0]                                 slice_rsp_grant;
  logic         [NUM_SLICES-1:0]                                 slice_rsp_valid;
  slice_rsp_t   [NUM_SLICES-1:0]                                 slice_rsp;
  logic         [NUM_SLICES-1:0][     Cores-1:0]                 slice_snp_pending;
  grant_t       [NUM_SLICES-1:0]                                 slice_snp_grant;
  logic         [NUM_SLICES-1:0]                                 slice_snp_valid;
  slice_snp_t   [NUM_SLICES-1:0]                                 slice_snp;
  route_error_t                                                  route_error;

  smn_router #(
      .NUM_SLICES(NUM_SLICES),
      .NUM_AGENTS(NUM_AGENTS)
  ) dut (
      .clk_i                (clk),
      .rst_ni               (rst_n),
      .init_done_i          (init_done),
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
      .rdat_ready_i         (rdat_ready),
      .rsp_valid_o          (rsp_valid),
      .rsp_o                (rsp),
      .rsp_ready_i          (rsp_ready),
      .snp_valid_o          (snp_valid),
      .snp_o                (snp),
      .snp_ready_i          (snp_ready),
      .slice_req_valid_o    (slice_req_valid),
      .slice_req_o          (slice_req),
      .slice_req_ready_i    (slice_req_ready),
      .slice_req_allowance_i(slice_req_allowance),
      .slice_wdat_valid_o   (slice_wdat_valid),
      .slice_wdat_o         (slice_wdat),
      .slice_wdat_ready_i   (slice_wdat_ready),
      .slice_srsp_valid_o   (slice_srsp_valid),
      .slice_srsp_o         (slice_srsp),
      .slice_srsp_ready_i   (slice_srsp_ready),
      .slice_rdat_pending_i (slice_rdat_pending),
      .slice_rdat_grant_o   (slice_rdat_grant),
      .slice_rdat_valid_i   (slice_rdat_valid),
      .slice_rdat_i         (slice_rdat),
      .slice_rsp_pending_i  (slice_rsp_pending),
      .slice_rsp_grant_o    (slice_rsp_grant),
      .slice_rsp_valid_i    (slice_rsp_valid),
      .slice_rsp_i          (slice_rsp),
      .slice_snp_pending_i  (slice_snp_pending),
      .slice_snp_grant_o    (slice_snp_grant),
      .slice_snp_valid_i    (slice_snp_valid),
      .slice_snp_i          (slice_snp),
      .route_error_o        (route_error)
  );

  // ---------------------------------------------------------------------
  // Reference routing and expected traffic
  // ---------------------------------------------------------------------

  // Slice hash written out again from the specification, not taken from the package
  function automatic int unsigned expected_slice(logic [45:0] addr);
    logic [3:0] folded;
    folded = '0;
    for (int unsigned group = 0; group < 10; group++) begin
      folded ^= addr[6+group*4+:4];
    end
    case (SliceBits)
      0: return 0;
      1: return ^folded;
      2: return {folded[3:2] ^ folded[1:0]};
      default: return folded;
    endcase
  endfunction

  // In order per source and destination
  req_t exp_req[NUM_AGENTS][NUM_SLICES][$];
  int unsigned exp_req_sent[NUM_AGENTS][NUM_SLICES][$];
  wdat_t exp_wdat[NUM_AGENTS][NUM_SLICES][$];
  srsp_t exp_srsp[Cores][NUM_SLICES][$];
  rdat_t exp_rdat[NUM_SLICES][NUM_AGENTS][$];
  rsp_t exp_rsp[NUM_SLICES][NUM_AGENTS][$];
  snp_t exp_snp[NUM_SLICES][Cores][$];

  // Counters for the figures
  int unsigned sent_req[NUM_AGENTS];
  int unsigned got_req[NUM_SLICES];
  int unsigned got_rdat_beats[NUM_AGENTS];
  int unsigned serial;
  int unsigned total_wdat, total_srsp, total_rsp, total_snp;

  // Beats for missing slices: sent, and reported by the router in all and
  // with their fields, by agent, and the slices each agent named
  int unsigned missing_sent, missing_reported;
  int unsigned missing_sent_by[NUM_AGENTS];
  int unsigned missing_first_by[NUM_AGENTS];
  logic [MaxSlices-1:0] missing_slices_by[NUM_AGENTS];

  // ---------------------------------------------------------------------
  // Agents: credits and inbound traffic
  // ---------------------------------------------------------------------

  int held_req[NUM_AGENTS];
  bit inject_req[NUM_AGENTS];
  req_t inject_value[NUM_AGENTS];
  int held_wdat[NUM_AGENTS];
  int held_srsp[Cores];
  logic init_done_q;

  function automatic req_t random_req(int unsigned agent);
    req_t r;
    r = '0;
    r.opcode = opcode_e'($urandom_range(9, 0));
    r.addr = {$urandom(), $urandom()};
    r.core_id = core_id_t'(agent);
    r.cls = class_id_t'($urandom());
    r.txn_id = txn_id_t'(serial);
    r.atomic_op = atomic_op_e'($urandom_range(6, 0));
    r.atomic_size = atomic_size_e'($urandom_range(1, 0));
    r.stash_target = core_id_t'($urandom());
    return r;
  endfunction

  function automatic slice_id_t missing_slice();
    return slice_id_t'($urandom_range(MaxSlices - 1, NUM_SLICES));
  endfunction

  function automatic void note_missing(int unsigned agent, slice_id_t slice);
    missing_sent++;
    missing_sent_by[agent]++;
    missing_slices_by[agent][slice] = 1'b1;
  endfunction

  // Moves an address to the given slice by flipping bits of its lowest hash group
  function automatic logic [45:0] steer(logic [45:0] addr, int unsigned slice);
    int unsigned now;
    now = expected_slice(addr);
    addr[6+:4] ^= 4'(now ^ slice);
    return addr;
  endfunction

  always @(posedge clk) begin
    init_done_q <= init_done;
    if (!rst_n) begin
      req_valid  <= '0;
      wdat_valid <= '0;
      srsp_valid <= '0;
      for (int a = 0; a < NUM_AGENTS; a++) begin
        held_req[a]  = 0;
        held_wdat[a] = 0;
      end
      for (int c = 0; c < Cores; c++) begin
        held_srsp[c] = 0;
      end
    end else begin
      // Credits seen in this cycle are usable from the next
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (req_credit[a] || wdat_credit[a] || (a < Cores && srsp_credit[a])) begin
          if (!init_done_q) begin
            fail($sformatf("agent %0d got a credit before initialization was done", a));
          end
        end
        held_req[a] += req_credit[a];
        held_wdat[a] += wdat_credit[a];
        if (held_req[a] > int'(ReqDepth)) begin
          fail($sformatf("agent %0d holds %0d REQ credits", a, held_req[a]));
        end
        if (held_wdat[a] > int'(WdatCredits)) begin
          fail($sformatf("agent %0d holds %0d WDAT credits", a, held_wdat[a]));
        end
      end
      for (int c = 0; c < Cores; c++) begin
        held_srsp[c] += srsp_credit[c];
        if (held_srsp[c] > int'(SrspCredits)) begin
          fail($sformatf("core %0d holds %0d SRSP credits", c, held_srsp[c]));
        end
      end

      // New transfers
      for (int a = 0; a < NUM_AGENTS; a++) begin
        bit may_send;
        bit stalled;
        may_send = traffic_on && (a < Cores || io_traffic);
        stalled  = (a == stalled_agent);

        req_valid[a] <= 1'b0;
        if (held_req[a] > 0 && (inject_req[a] || (may_send && (saturate_req || stalled || chance(
                req_rate
            ))))) begin
          req_t r;
          r = inject_req[a] ? inject_value[a] : random_req(a);
          if (!inject_req[a] && (stalled || (focus_percent != 0 && chance(focus_percent)))) begin
            r.addr = steer(r.addr, focus_slice);
          end
          inject_req[a] = 0;
          serial++;
          req[a] <= r;
          req_valid[a] <= 1'b1;
          held_req[a]--;
          sent_req[a]++;
          exp_req[a][expected_slice(r.addr)].push_back(r);
          exp_req_sent[a][expected_slice(r.addr)].push_back(cycle);
        end

        wdat_valid[a] <= 1'b0;
        if (held_wdat[a] > 0 && (missing_burst || (may_send && chance(wdat_rate)))) begin
          wdat_t w;
          w.data   = {8{$urandom()}};
          w.beat   = 1'($urandom());
          w.slice  = slice_id_t'($urandom_range(NUM_SLICES - 1, 0));
          w.handle = handle_t'($urandom());
          if (missing_burst || chance(missing_rate)) begin
            w.slice = missing_slice();
            note_missing(a, w.slice);
          end else begin
            exp_wdat[a][w.slice].push_back(w);
          end
          wdat[a] <= w;
          wdat_valid[a] <= 1'b1;
          held_wdat[a]--;
        end

        if (a < Cores) begin
          srsp_valid[a] <= 1'b0;
          if (held_srsp[a] > 0 && (missing_burst || (may_send && chance(srsp_rate)))) begin
            srsp_t r;
            r.kind = srsp_kind_e'($urandom());
            r.slice = slice_id_t'($urandom_range(NUM_SLICES - 1, 0));
            r.handle = handle_t'($urandom());
            r.state = priv_state_e'($urandom());
            r.data_follows = 1'($urandom());
            if (missing_burst || chance(missing_rate)) begin
              r.slice = missing_slice();
              note_missing(a, r.slice);
            end else begin
              exp_srsp[a][r.slice].push_back(r);
            end
            srsp[a] <= r;
            srsp_valid[a] <= 1'b1;
            held_srsp[a]--;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Slices: request buffer and trackers
  // ---------------------------------------------------------------------

  // Like the slice arbiter, each slice registers a request at its edge, then
  // takes it into a buffer and issues one a cycle at most, the oldest whose
  // agent holds fewer trackers than the limit. The ready leaves room for the
  // request in the edge register. The allowance it shows in a cycle is the
  // limit less the agent's busy trackers and buffered requests, counting
  // every request taken before the cycle before. A request that arrives with
  // no allowance left, counting the one in the edge register, is an error,
  // because it could sit in the buffer and keep other agents out.
  int unsigned slice_buffer[NUM_SLICES][$];
  int unsigned slice_edge[NUM_SLICES][$];
  int busy[NUM_SLICES][NUM_AGENTS];
  int unsigned retire_agent[NUM_SLICES][$];
  longint retire_due[NUM_SLICES][$];
  int unsigned stall_waits, stall_worst_wait;
  int unsigned stall_peak_trackers;

  function automatic int buffered(int unsigned s, int unsigned a);
    int count;
    count = 0;
    for (int i = 0; i < slice_buffer[s].size(); i++) begin
      if (slice_buffer[s][i] == a) count++;
    end
    return count;
  endfunction

  function automatic int at_edge(int unsigned s, int unsigned a);
    int count;
    count = 0;
    for (int i = 0; i < slice_edge[s].size(); i++) begin
      if (slice_edge[s][i] == a) count++;
    end
    return count;
  endfunction

  // A fixed hold draws no random number, so the saturation tests see the
  // same traffic whatever the tracker model does
  function automatic int unsigned hold_time();
    return (hold_min == hold_max) ? hold_min : $urandom_range(hold_max, hold_min);
  endfunction

  function automatic bit stalled_at(int unsigned s, int unsigned a);
    return (int'(a) == stalled_agent) && (s == focus_slice);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_req_ready <= '0;
      slice_req_allowance <= '0;
      slice_wdat_ready <= '0;
      slice_srsp_ready <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        // Last cycle's request leaves the edge register for the buffer
        while (slice_edge[s].size() != 0) begin
          slice_buffer[s].push_back(slice_edge[s].pop_front());
        end
        if (slice_req_valid[s] && slice_req_ready[s]) begin
          int a;
          a = int'(slice_req[s].agent);
          got_req[s]++;
          if (a >= NUM_AGENTS) begin
            fail($sformatf("slice %0d got a request from agent %0d", s, a));
          end else if (exp_req[a][s].size() == 0) begin
            fail($sformatf("slice %0d got an unexpected request from agent %0d", s, a));
          end else if (exp_req[a][s][0] != slice_req[s].req) begin
            fail($sformatf(
                 "slice %0d got request %h from agent %0d, expected %h",
                 s,
                 slice_req[s].req,
                 a,
                 exp_req[a][s][0]
                 ));
          end else begin
            int unsigned waited;
            void'(exp_req[a][s].pop_front());
            waited = cycle - exp_req_sent[a][s].pop_front();
            if (stalled_agent >= 0 && s == focus_slice && a != stalled_agent) begin
              stall_waits++;
              if (waited > stall_worst_wait) stall_worst_wait = waited;
            end
            if (busy[s][a] + buffered(s, a) + at_edge(s, a) >= int'(tracker_limit)) begin
              fail($sformatf(
                   "slice %0d got a request of agent %0d with no allowance (%0d busy, %0d buffered, limit %0d)",
                   s,
                   a,
                   busy[s][a],
                   buffered(
                       s, a
                   ),
                   tracker_limit
                   ));
            end
            slice_edge[s].push_back(a);
          end
        end

        // Retirements, then one issue from the buffer
        for (int i = retire_due[s].size() - 1; i >= 0; i--) begin
          if (retire_due[s][i] >= 0 && retire_due[s][i] <= longint'(cycle)) begin
            busy[s][retire_agent[s][i]]--;
            retire_due[s].delete(i);
            retire_agent[s].delete(i);
          end
        end
        if (issue_rate >= 100 || chance(issue_rate)) begin
          for (int i = 0; i < slice_buffer[s].size(); i++) begin
            int unsigned a;
            a = slice_buffer[s][i];
            if (busy[s][a] < int'(tracker_limit)) begin
              busy[s][a]++;
              retire_agent[s].push_back(a);
              retire_due[s].push_back(stalled_at(s, a) ? -1 : longint'(cycle + hold_time()));
              slice_buffer[s].delete(i);
              break;
            end
          end
        end
        if (stalled_agent >= 0 && s == focus_slice && busy[s][stalled_agent] > int'(stall_peak_trackers)) begin
          stall_peak_trackers = busy[s][stalled_agent];
        end

        for (int a = 0; a < NUM_AGENTS; a++) begin
          int left;
          left = int'(tracker_limit) - busy[s][a] - buffered(s, a);
          if (left < 0) left = 0;
          if (left > int'(AllowanceMax)) left = AllowanceMax;
          slice_req_allowance[s][a] <= AllowanceW'(left);
        end

        if (slice_wdat_valid[s] && slice_wdat_ready[s]) begin
          int a;
          a = int'(slice_wdat[s].agent);
          if (a >= NUM_AGENTS || exp_wdat[a][s].size() == 0) begin
            fail($sformatf("slice %0d got unexpected WDAT from agent %0d", s, a));
          end else if (exp_wdat[a][s][0] != slice_wdat[s].wdat) begin
            fail($sformatf("slice %0d got WDAT out of order from agent %0d", s, a));
          end else begin
            void'(exp_wdat[a][s].pop_front());
            total_wdat++;
          end
        end

        if (slice_srsp_valid[s] && slice_srsp_ready[s]) begin
          int c;
          c = int'(slice_srsp[s].core);
          if (exp_srsp[c][s].size() == 0) begin
            fail($sformatf("slice %0d got unexpected SRSP from core %0d", s, c));
          end else if (exp_srsp[c][s][0] != slice_srsp[s].srsp) begin
            fail($sformatf("slice %0d got SRSP out of order from core %0d", s, c));
          end else begin
            void'(exp_srsp[c][s].pop_front());
            total_srsp++;
          end
        end

        slice_req_ready[s]  <= (slice_buffer[s].size() + slice_edge[s].size() < SliceEntries) &&
            (s != blocked_slice) && chance(
            slice_ready_rate
        );
        slice_wdat_ready[s] <= chance(slice_ready_rate);
        slice_srsp_ready[s] <= chance(slice_ready_rate);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Slices: outbound queues with the pending, grant and stream handshake
  // ---------------------------------------------------------------------

  // Lines per slice and agent, each a message of one or two beats, with the
  // cycle in which its beat 0 is written. A line enters the queue in the
  // cycle before that write, when the slice raises pending for it.
  rdat_t rdat_queue[NUM_SLICES][NUM_AGENTS][$];
  int unsigned rdat_written[NUM_SLICES][NUM_AGENTS][$];
  int unsigned rdat_lines[NUM_SLICES];
  rsp_t rsp_queue[NUM_SLICES][NUM_AGENTS][$];
  int unsigned rsp_count[NUM_SLICES];
  snp_t snp_queue[NUM_SLICES][Cores][$];
  int unsigned snp_count[NUM_SLICES];
  int unsigned snp_withdrawn_at[NUM_SLICES][Cores];
  int unsigned total_withdrawn, total_stale_grants;

  // Stream state: 0 idle, 1 beat 0 out, 2 beat 1 out. The grant is
  // registered first, as the slice does at its edge.
  int unsigned rdat_stream[NUM_SLICES];
  grant_t rdat_grant_q[NUM_SLICES];
  rdat_t rdat_line[NUM_SLICES];
  int unsigned rdat_dest[NUM_SLICES];

  // A line announced in this cycle or at the coming edge has beat 0 written
  // in the cycle after its announcement, which is returned
  function automatic int unsigned add_line(int unsigned s, int unsigned a, rdat_t line);
    rdat_queue[s][a].push_back(line);
    rdat_written[s][a].push_back(cycle + 2);
    rdat_lines[s]++;
    return cycle + 2;
  endfunction

  function automatic int unsigned random_dest(int unsigned dests);
    if (saturate_rdat) begin
      return $urandom_range(Cores - 1, 0);
    end
    return $urandom_range(dests - 1, 0);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      slice_rdat_valid <= '0;
      slice_rsp_valid <= '0;
      slice_snp_valid <= '0;
      slice_rdat_pending <= '0;
      slice_rsp_pending <= '0;
      slice_snp_pending <= '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        rdat_stream[s]  = 0;
        rdat_grant_q[s] = '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        int unsigned d;
        bit grant_now;

        // RDAT: a registered grant is legal during beat 1 or when idle, never
        // during beat 0. It reads the head of the agent's list, which holds a
        // line from the cycle after its beat 0 is written, so the grant must
        // not come before that write.
        grant_now = rdat_grant_q[s].valid;
        d = rdat_grant_q[s].agent;
        rdat_grant_q[s] = slice_rdat_grant[s];
        if (grant_now) begin
          if (d >= NUM_AGENTS || rdat_queue[s][d].size() == 0) begin
            fail($sformatf("RDAT grant to slice %0d for agent %0d with nothing pending", s, d));
            grant_now = 0;
          end else if (rdat_written[s][d][0] > cycle - 1) begin
            fail($sformatf(
                 "RDAT grant to slice %0d for agent %0d in cycle %0d, before beat 0 is written in %0d",
                 s,
                 d,
                 cycle - 1,
                 rdat_written[s][d][0]
                 ));
            grant_now = 0;
          end else if (rdat_stream[s] == 1) begin
            fail($sformatf("RDAT grant to slice %0d while it sends beat 0", s));
            grant_now = 0;
          end
        end
        if (grant_now) begin
          rdat_line[s] = rdat_queue[s][d].pop_front();
          void'(rdat_written[s][d].pop_front());
          rdat_dest[s] = d;
          rdat_lines[s]--;
          rdat_stream[s] = 1;
        end else if (rdat_stream[s] == 1 && !rdat_line[s].last) begin
          rdat_stream[s] = 2;
        end else begin
          rdat_stream[s] = 0;
        end
        slice_rdat_valid[s] <= (rdat_stream[s] != 0);
        if (rdat_stream[s] != 0) begin
          slice_rdat_t out;
          out.rdat  = rdat_line[s];
          out.agent = agent_id_t'(rdat_dest[s]);
          if (rdat_stream[s] == 2) begin
            out.rdat.beat = 1'b1;
            out.rdat.last = 1'b1;
            out.rdat.data = ~rdat_line[s].data;
          end
          slice_rdat[s] <= out;
          exp_rdat[s][rdat_dest[s]].push_back(out.rdat);
        end

        // RSP and SNP: one beat in the cycle after the grant
        slice_rsp_valid[s] <= 1'b0;
        if (slice_rsp_grant[s].valid) begin
          d = slice_rsp_grant[s].agent;
          if (d >= NUM_AGENTS || rsp_queue[s][d].size() == 0) begin
            fail($sformatf("RSP grant to slice %0d for agent %0d with nothing pending", s, d));
          end else begin
            slice_rsp_t out;
            out.rsp   = rsp_queue[s][d].pop_front();
            out.agent = agent_id_t'(d);
            rsp_count[s]--;
            slice_rsp[s] <= out;
            slice_rsp_valid[s] <= 1'b1;
            exp_rsp[s][d].push_back(out.rsp);
          end
        end

        slice_snp_valid[s] <= 1'b0;
        if (slice_snp_grant[s].valid) begin
          d = slice_snp_grant[s].agent;
          if (d < Cores && snp_queue[s][d].size() == 0 && snp_withdrawn_at[s][d] + 1 == cycle) begin
            // Granted on the pending bit of the cycle it was withdrawn in
            total_stale_grants++;
          end else if (d >= Cores || snp_queue[s][d].size() == 0) begin
            fail($sformatf("SNP grant to slice %0d for core %0d with nothing pending", s, d));
          end else begin
            slice_snp_t out;
            out.snp  = snp_queue[s][d].pop_front();
            out.core = core_id_t'(d);
            snp_count[s]--;
            slice_snp[s] <= out;
            slice_snp_valid[s] <= 1'b1;
            exp_snp[s][d].push_back(out.snp);
          end
        end

        // A snoop can be withdrawn, as when its slot gives up. The router
        // may still grant it on the stale pending bit, and then gets nothing.
        if (traffic_on && chance(snp_withdraw_rate)) begin
          d = $urandom_range(Cores - 1, 0);
          if (snp_queue[s][d].size() != 0) begin
            void'(snp_queue[s][d].pop_back());
            snp_count[s]--;
            snp_withdrawn_at[s][d] = cycle;
            total_withdrawn++;
          end
        end

        // New messages
        while (traffic_on && s != quiet_slice && rdat_lines[s] < RespLines && (saturate_rdat ||
                                                                               chance(
            rdat_rate
        ))) begin
          rdat_t line;
          do begin
            d = random_dest(NUM_AGENTS);
          end while (int'(d) == quiet_agent);
          line.data = {8{$urandom()}};
          line.beat = 1'b0;
          line.last = atomic_lines && chance(10);
          line.txn_id = txn_id_t'($urandom());
          line.slice = slice_id_t'(s);
          line.handle = handle_t'($urandom());
          line.state = priv_state_e'($urandom());
          line.err = resp_err_e'($urandom_range(5, 0));
          line.stash = 1'($urandom());
          void'(add_line(s, d, line));
          if (!saturate_rdat) begin
            break;
          end
        end
        if (traffic_on && rsp_count[s] < RspSlots && chance(rsp_rate)) begin
          rsp_t r;
          d = random_dest(NUM_AGENTS);
          r.kind = rsp_kind_e'($urandom_range(1, 0));
          r.txn_id = txn_id_t'($urandom());
          r.slice = slice_id_t'(s);
          r.handle = handle_t'($urandom());
          r.state = priv_state_e'($urandom());
          r.err = resp_err_e'($urandom_range(5, 0));
          rsp_queue[s][d].push_back(r);
          rsp_count[s]++;
        end
        if (traffic_on && snp_count[s] < SnoopSlots && chance(snp_rate)) begin
          snp_t n;
          d = $urandom_range(Cores - 1, 0);
          n.kind = snp_kind_e'($urandom_range(2, 0));
          n.line_addr = {$urandom(), 8'($urandom())};
          n.slice = slice_id_t'(s);
          n.handle = handle_t'($urandom());
          snp_queue[s][d].push_back(n);
          snp_count[s]++;
        end

        // RSP and SNP pending leave flops and reflect the registered grant and
        // the new messages. RDAT pending is what the slice's pending flop would
        // load at the coming edge, where the grant now registered pops its line
        // and the lines announced here are written.
        for (int a = 0; a < NUM_AGENTS; a++) begin
          int unsigned popping;
          popping = rdat_grant_q[s].valid && int'(rdat_grant_q[s].agent) == a &&
              rdat_queue[s][a].size() != 0;
          slice_rdat_pending[s][a] <= (rdat_queue[s][a].size() > popping);
          slice_rsp_pending[s][a]  <= (rsp_queue[s][a].size() != 0);
          if (a < Cores) begin
            slice_snp_pending[s][a] <= (snp_queue[s][a].size() != 0);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Agents: outbound arrivals
  // ---------------------------------------------------------------------

  // Beat 1 that must follow an accepted beat 0 with no other beat between
  bit rdat_mid_line [NUM_AGENTS];
  bit rdat_beat1_due[NUM_AGENTS];

  always @(posedge clk) begin
    if (!rst_n) begin
      rdat_ready <= '0;
      rsp_ready  <= '0;
      snp_ready  <= '0;
      for (int a = 0; a < NUM_AGENTS; a++) begin
        rdat_mid_line[a]  = 0;
        rdat_beat1_due[a] = 0;
      end
    end else begin
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (rdat_beat1_due[a] && !rdat_valid[a]) begin
          fail($sformatf("agent %0d: beat 1 did not follow beat 0", a));
        end
        rdat_beat1_due[a] = 0;
        if (rdat_valid[a] && rdat_ready[a]) begin
          int s;
          s = int'(rdat[a].slice);
          got_rdat_beats[a]++;
          if (s >= NUM_SLICES || exp_rdat[s][a].size() == 0) begin
            fail($sformatf("agent %0d got an unexpected RDAT beat from slice %0d", a, s));
          end else if (exp_rdat[s][a][0] != rdat[a]) begin
            fail($sformatf(
                 "agent %0d got RDAT %h from slice %0d, expected %h",
                 a,
                 rdat[a],
                 s,
                 exp_rdat[s][a][0]
                 ));
          end else begin
            void'(exp_rdat[s][a].pop_front());
          end
          if (rdat_mid_line[a] != rdat[a].beat) begin
            fail($sformatf("agent %0d got beat %0d of a line out of turn", a, rdat[a].beat));
          end
          rdat_mid_line[a]  = !rdat[a].last;
          rdat_beat1_due[a] = !rdat[a].last;
        end

        if (rsp_valid[a] && rsp_ready[a]) begin
          int s;
          s = int'(rsp[a].slice);
          if (s >= NUM_SLICES || exp_rsp[s][a].size() == 0 || exp_rsp[s][a][0] != rsp[a]) begin
            fail($sformatf("agent %0d got an unexpected RSP from slice %0d", a, s));
          end else begin
            void'(exp_rsp[s][a].pop_front());
            total_rsp++;
          end
        end

        if (a < Cores && snp_valid[a] && snp_ready[a]) begin
          int s;
          s = int'(snp[a].slice);
          if (s >= NUM_SLICES || exp_snp[s][a].size() == 0 || exp_snp[s][a][0] != snp[a]) begin
            fail($sformatf("core %0d got an unexpected SNP from slice %0d", a, s));
          end else begin
            void'(exp_snp[s][a].pop_front());
            total_snp++;
          end
        end

        rdat_ready[a] <= chance(agent_ready_rate);
        rsp_ready[a]  <= chance(agent_ready_rate);
        if (a < Cores) begin
          snp_ready[a] <= chance(agent_ready_rate);
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_models();
    missing_sent = 0;
    missing_reported = 0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      missing_sent_by[a]   = 0;
      missing_first_by[a]  = 0;
      missing_slices_by[a] = '0;
    end
    for (int a = 0; a < NUM_AGENTS; a++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        exp_req[a][s].delete();
        exp_req_sent[a][s].delete();
        busy[s][a] = 0;
        exp_wdat[a][s].delete();
        exp_rdat[s][a].delete();
        exp_rsp[s][a].delete();
        rdat_queue[s][a].delete();
        rdat_written[s][a].delete();
        rsp_queue[s][a].delete();
        if (a < Cores) begin
          exp_srsp[a][s].delete();
          exp_snp[s][a].delete();
          snp_queue[s][a].delete();
        end
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      rdat_lines[s] = 0;
      rsp_count[s]  = 0;
      snp_count[s]  = 0;
      slice_buffer[s].delete();
      slice_edge[s].delete();
      retire_agent[s].delete();
      retire_due[s].delete();
    end
  endtask

  task automatic start(int unsigned init_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    wait_cycles(4);
    reset_models();
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(init_cycles);
    @(negedge clk);
    init_done = 1'b1;
  endtask

  // Everything sent is delivered once all readies are high and traffic stops
  task automatic drain(int unsigned limit);
    int unsigned left;
    traffic_on = 0;
    agent_ready_rate = 100;
    slice_ready_rate = 100;
    issue_rate = 100;
    for (int unsigned k = 0; k < limit; k++) begin
      left = 0;
      @(posedge clk);
      for (int s = 0; s < NUM_SLICES; s++) begin
        left += rdat_lines[s] + rsp_count[s] + snp_count[s];
        for (int a = 0; a < NUM_AGENTS; a++) begin
          left += exp_req[a][s].size() + exp_wdat[a][s].size() + exp_rdat[s][a].size()
              + exp_rsp[s][a].size();
          if (a < Cores) begin
            left += exp_srsp[a][s].size() + exp_snp[s][a].size();
          end
        end
      end
      if (left == 0) begin
        return;
      end
    end
    fail($sformatf("%0d messages still undelivered after the drain", left));
  endtask

  // Credits come back to the full depth once the ports are empty
  task automatic check_credits_returned();
    wait_cycles(2 * ReqDepth + 4);
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (held_req[a] != int'(ReqDepth) || held_wdat[a] != int'(WdatCredits)) begin
        fail($sformatf(
             "agent %0d holds %0d REQ and %0d WDAT credits when idle", a, held_req[a], held_wdat[a]
             ));
      end
      if (a < Cores && held_srsp[a] != int'(SrspCredits)) begin
        fail($sformatf("core %0d holds %0d SRSP credits when idle", a, held_srsp[a]));
      end
    end
  endtask

  task automatic set_random_traffic();
    req_rate = 40;
    wdat_rate = 30;
    srsp_rate = 30;
    rdat_rate = 40;
    rsp_rate = 40;
    snp_rate = 30;
    snp_withdraw_rate = 0;
    agent_ready_rate = 70;
    slice_ready_rate = 75;
    io_traffic = 1;
    atomic_lines = 1;
    saturate_req = 0;
    saturate_rdat = 0;
    missing_rate = 0;
    missing_burst = 0;
    tracker_limit = $urandom_range(8, 1);
    hold_min = 1;
    hold_max = 40;
    issue_rate = 80;
    stalled_agent = -1;
    focus_slice = 0;
    focus_percent = 0;
    blocked_slice = -1;
    quiet_slice = -1;
    quiet_agent = -1;
  endtask

  // Lets the stalled agent's trackers retire
  task automatic release_stall();
    if (stalled_agent >= 0) begin
      for (int i = 0; i < retire_due[focus_slice].size(); i++) begin
        if (retire_due[focus_slice][i] < 0) begin
          retire_due[focus_slice][i] = longint'(cycle + hold_time());
        end
      end
    end
    stalled_agent = -1;
  endtask

  task automatic test_random();
    set_random_traffic();
    snp_withdraw_rate = 3;
    start(40);
    traffic_on = 1;
    wait_cycles(traffic_cycles / 2);
    // A higher limit takes effect at once; a lower one would let requests
    // already in flight arrive past it, as intended, so it is not tried here
    tracker_limit += $urandom_range(8, 0);
    wait_cycles(traffic_cycles / 2);
    drain(4000);
    check_credits_returned();
  endtask

  // One agent sends only to the focus slice and never lets its trackers
  // there retire. It must end up holding exactly the limit, its further
  // requests must wait in its own port, and every other agent's requests to
  // that slice must still go through.
  task automatic test_stall();
    int unsigned others_before;
    int unsigned others_left;
    set_random_traffic();
    tracker_limit = $urandom_range(6, 2);
    hold_min = 1;
    hold_max = 12;
    // About 0.4 requests a cycle toward the focus slice from the others at 16 cores
    req_rate = ((NUM_SLICES >= 16) ? 15 : 8) * NumCores / Cores;
    focus_slice = $urandom_range(NUM_SLICES - 1, 0);
    focus_percent = 10;
    stalled_agent = StalledCore;
    slice_ready_rate = 90;
    issue_rate = 90;
    stall_waits = 0;
    stall_worst_wait = 0;
    stall_peak_trackers = 0;
    start(20);
    traffic_on = 1;
    wait_cycles(traffic_cycles);

    // Everyone else stops; their requests to the focus slice must all arrive
    traffic_on = 0;
    for (int unsigned k = 0; k < 400; k++) begin
      others_left = 0;
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (a != stalled_agent) others_left += exp_req[a][focus_slice].size();
      end
      if (others_left == 0) break;
      @(posedge clk);
    end
    $display("Stall at slice %0d, limit %0d: %0d other requests, longest wait %0d cycles",
             focus_slice, tracker_limit, stall_waits, stall_worst_wait);
    if (others_left != 0) begin
      fail($sformatf("%0d requests of other agents held up behind the stalled agent", others_left));
    end
    if (stall_waits < traffic_cycles / 20) begin
      fail($sformatf("only %0d requests of other agents reached the stalled slice", stall_waits));
    end
    if (stall_worst_wait > 200) begin
      fail($sformatf("a request beside the stalled agent waited %0d cycles", stall_worst_wait));
    end
    if (busy[focus_slice][stalled_agent] != int'(tracker_limit) ||
        stall_peak_trackers != tracker_limit) begin
      fail($sformatf(
           "stalled agent holds %0d trackers (peak %0d), limit %0d",
           busy[focus_slice][stalled_agent],
           stall_peak_trackers,
           tracker_limit
           ));
    end
    if (buffered(focus_slice, stalled_agent) != 0) begin
      fail("stalled agent has requests in the slice's buffer");
    end
    if (exp_req[stalled_agent][focus_slice].size() == 0) begin
      fail("stalled agent has no request waiting in its port");
    end
    others_before = got_req[focus_slice];

    // Released, it finishes too
    release_stall();
    drain(4000);
    check_credits_returned();
    if (got_req[focus_slice] == others_before) fail("stalled agent never resumed");
  endtask

  // Reset in the middle of traffic, then the same checks on the traffic after it
  task automatic test_reset();
    set_random_traffic();
    start(20);
    traffic_on = 1;
    wait_cycles(traffic_cycles / 2);
    traffic_on = 0;
    start(30);
    traffic_on = 1;
    wait_cycles(traffic_cycles / 2);
    drain(4000);
    check_credits_returned();
  endtask

  // Every dropped beat is reported once, the first of a cycle with the agent
  // and slice field of a beat that agent sent for a missing slice
  always @(posedge clk) begin
    if (rst_n) begin
      if (route_error.valid) begin
        if (32'(route_error.agent) >= NUM_AGENTS) begin
          fail($sformatf("drop reported for agent %0d", route_error.agent));
        end else begin
          missing_first_by[route_error.agent]++;
          if (missing_first_by[route_error.agent] > missing_sent_by[route_error.agent]) begin
            fail($sformatf(
                 "agent %0d has more drops reported than it sent beats for missing slices",
                 route_error.agent
                 ));
          end
          if (!missing_slices_by[route_error.agent][route_error.slice]) begin
            fail($sformatf(
                 "drop of agent %0d reported with slice %0d, which it never named",
                 route_error.agent,
                 route_error.slice
                 ));
          end
        end
      end else if (route_error.others != '0) begin
        fail("drops counted with no first drop");
      end
      missing_reported += 32'(route_error.valid) + 32'(route_error.others);
      if (missing_reported > missing_sent) begin
        fail($sformatf(
             "%0d drops reported, %0d beats sent for missing slices", missing_reported, missing_sent
             ));
      end
    end
  end

  task automatic check_missing_reported();
    wait_cycles(4);
    $display("Missing slices: %0d beats sent, %0d drops reported", missing_sent, missing_reported);
    if (missing_reported != missing_sent) begin
      fail($sformatf(
           "%0d beats for missing slices, %0d drops reported", missing_sent, missing_reported));
    end
  endtask

  // Beats for missing slices among the other traffic, then one from every
  // port in the same cycle into empty FIFOs. The burst must be reported in
  // one cycle, as the WDAT beat of agent 0 and every other port counted.
  task automatic test_missing();
    int unsigned reported_before;
    set_random_traffic();
    missing_rate = 15;
    start(30);
    traffic_on = 1;
    wait_cycles(traffic_cycles);
    drain(4000);
    check_missing_reported();
    check_credits_returned();

    reported_before = missing_reported;
    @(negedge clk);
    missing_burst = 1;
    @(negedge clk);
    missing_burst = 0;
    for (int unsigned k = 0; k < 8 && !route_error.valid; k++) begin
      @(negedge clk);
    end
    if (!route_error.valid || route_error.agent != '0
        || 32'(route_error.others) != NUM_AGENTS + Cores - 1) begin
      fail($sformatf(
           "burst reported as agent %0d with %0d others, agent 0 with %0d expected",
           route_error.agent,
           route_error.others,
           NUM_AGENTS + Cores - 1
           ));
    end
    @(negedge clk);
    if (route_error.valid) fail("burst reported over more than one cycle");
    check_missing_reported();
    if (missing_reported - reported_before != NUM_AGENTS + Cores) begin
      fail(
          $sformatf(
          "burst of %0d beats, %0d reported", NUM_AGENTS + Cores, missing_reported - reported_before
          ));
    end
    check_credits_returned();
  endtask

  // A slice that takes no request: four agents send it four requests each,
  // and exactly as many leave the ports as its router FIFO holds, which the
  // credits returned for them show. Every agent stays below its allowance.
  task automatic test_slice_fifo();
    int unsigned senders, returned;
    set_random_traffic();
    io_traffic = 0;
    tracker_limit = 16;
    blocked_slice = $urandom_range(NUM_SLICES - 1, 0);
    senders = (NUM_AGENTS < 4) ? NUM_AGENTS : 4;
    start(10);
    wait_cycles(2 * ReqDepth);
    for (int unsigned k = 0; k < 4; k++) begin
      @(negedge clk);
      for (int unsigned a = 0; a < senders; a++) begin
        inject_value[a] = random_req(a);
        inject_value[a].addr = steer(inject_value[a].addr, blocked_slice);
        inject_req[a] = 1;
      end
      @(negedge clk);
    end
    wait_cycles(40);
    returned = 0;
    for (int unsigned a = 0; a < senders; a++) begin
      returned += held_req[a] - (int'(ReqDepth) - 4);
    end
    $display("Slice FIFO: %0d of %0d requests left the ports for blocked slice %0d", returned,
             4 * senders, blocked_slice);
    if (returned != SliceFifoEntries) begin
      fail($sformatf(
           "%0d requests left the ports for a blocked slice, %0d expected",
           returned,
           SliceFifoEntries
           ));
    end
    blocked_slice = -1;
    drain(2000);
    check_credits_returned();
  endtask

  // Requests from one agent to one slice, each offered once the agent has
  // taken the one before
  task automatic send_to_slice(int unsigned agent, int unsigned slice, int unsigned count);
    int unsigned sent_before;
    sent_before = sent_req[agent];
    while (sent_req[agent] - sent_before < count) begin
      @(negedge clk);
      if (!inject_req[agent] && sent_req[agent] - sent_before < count) begin
        inject_value[agent] = random_req(agent);
        inject_value[agent].addr = steer(inject_value[agent].addr, slice);
        inject_req[agent] = 1;
      end
    end
  endtask

  // One agent alone toward a slice that takes no request. Its allowance
  // stops at 7, so 7 of its 10 requests leave the port while the FIFO holds
  // 8, and a request of another agent still takes the last place.
  task automatic test_slice_cap();
    int unsigned sender, other, first_left, second_left;
    set_random_traffic();
    io_traffic = 0;
    tracker_limit = 16;
    blocked_slice = $urandom_range(NUM_SLICES - 1, 0);
    sender = $urandom_range(Cores - 1, 0);
    other = (sender + 1) % Cores;
    start(10);
    wait_cycles(2 * ReqDepth);

    send_to_slice(sender, blocked_slice, 10);
    wait_cycles(40);
    first_left = held_req[sender] - (int'(ReqDepth) - 10);
    send_to_slice(other, blocked_slice, 2);
    wait_cycles(40);
    second_left = held_req[other] - (int'(ReqDepth) - 2);
    $display("Slice cap: %0d of 10 from agent %0d and %0d of 2 from agent %0d left for slice %0d",
             first_left, sender, second_left, other, blocked_slice);
    if (first_left != AllowanceMax) begin
      fail($sformatf(
           "%0d requests of one agent left for a blocked slice, %0d expected",
           first_left,
           AllowanceMax
           ));
    end
    if (second_left != SliceFifoEntries - AllowanceMax) begin
      fail($sformatf(
           "%0d requests of a second agent left for a blocked slice, %0d expected",
           second_left,
           SliceFifoEntries - AllowanceMax
           ));
    end

    blocked_slice = -1;
    drain(2000);
    check_credits_returned();
  endtask

  // One agent alone streams to one slice that is always ready. It keeps four
  // requests in flight, under the allowance of 7, so the slice takes one
  // request every cycle.
  task automatic test_slice_stream();
    localparam int unsigned Count = 200;
    int unsigned target, taken_before, first_at, last_at;
    set_random_traffic();
    io_traffic = 0;
    agent_ready_rate = 100;
    slice_ready_rate = 100;
    tracker_limit = 16;
    hold_min = 1;
    hold_max = 1;
    issue_rate = 100;
    target = $urandom_range(NUM_SLICES - 1, 0);
    start(10);
    wait_cycles(2 * ReqDepth);

    taken_before = got_req[target];
    fork
      send_to_slice(LatencyAgent, target, Count);
      begin
        while (got_req[target] == taken_before) @(negedge clk);
        first_at = cycle;
        while (got_req[target] - taken_before < Count) @(negedge clk);
        last_at = cycle;
      end
    join
    $display("Slice stream: %0d requests of agent %0d reached slice %0d in %0d cycles", Count,
             LatencyAgent, target, last_at - first_at + 1);
    if (last_at - first_at + 1 != Count) begin
      fail($sformatf(
           "a stream of %0d requests took %0d cycles at the slice", Count, last_at - first_at + 1));
    end
    drain(2000);
    check_credits_returned();
  endtask

  // Lowest of the rates, printed with each rate on a line of its own
  function automatic real lowest_rate(string headline, string unit, string name, real rates[$],
                                      int unsigned window);
    real worst;
    worst = 1.0;
    foreach (rates[i]) begin
      if (rates[i] < worst) begin
        worst = rates[i];
      end
    end
    $display("%s %.3f %s a cycle over %0d cycles", headline, worst, unit, window);
    foreach (rates[i]) begin
      $display("  %s %2d: %.3f", name, i, rates[i]);
    end
    return worst;
  endfunction

  // Every port sends whenever it holds a credit, uniform over the slices,
  // and every slice is ready in a random 95 % of cycles with allowance to
  // spare. The ports' lists then hold requests for every slice nearly all
  // the time, and each slice must take at least 0.9 requests a cycle, which
  // a read-hit rate of 0.45 lines a cycle per slice needs when every read is
  // followed by an EvictClean.
  task automatic test_slice_rate();
    int unsigned window;
    int unsigned start_count[NUM_SLICES];
    real worst, rates[$];
    set_random_traffic();
    wdat_rate = 0;
    srsp_rate = 0;
    rdat_rate = 0;
    rsp_rate = 0;
    snp_rate = 0;
    saturate_req = 1;
    agent_ready_rate = 100;
    slice_ready_rate = 95;
    tracker_limit = 16;
    hold_min = 1;
    hold_max = 1;
    issue_rate = 100;
    start(10);
    traffic_on = 1;
    wait_cycles(500);
    for (int s = 0; s < NUM_SLICES; s++) begin
      start_count[s] = got_req[s];
    end
    window = traffic_cycles;
    wait_cycles(window);
    for (int s = 0; s < NUM_SLICES; s++) begin
      rates.push_back(real'(got_req[s] - start_count[s]) / real'(window));
    end
    worst = lowest_rate("Slice rate: lowest slice", "requests", "slice", rates, window);
    if (worst < 0.9) begin
      fail($sformatf("a slice took %.3f requests a cycle, below 0.9", worst));
    end
    drain(2000);
    check_credits_returned();
  endtask

  // Unloaded latency: port to slice for REQ, pending to agent valid for RDAT
  task automatic test_latency();
    int unsigned sent_at, seen_at;
    int unsigned target;
    set_random_traffic();
    agent_ready_rate = 100;
    slice_ready_rate = 100;
    tracker_limit = 16;
    issue_rate = 100;
    start(10);
    wait_cycles(2 * ReqDepth);

    // REQ: from the cycle the port sees valid to the cycle the slice does
    @(negedge clk);
    inject_value[LatencyAgent] = random_req(LatencyAgent);
    inject_req[LatencyAgent] = 1;
    target = expected_slice(inject_value[LatencyAgent].addr);
    while (!req_valid[LatencyAgent]) begin
      @(negedge clk);
    end
    sent_at = cycle;
    while (!slice_req_valid[target]) begin
      @(negedge clk);
    end
    seen_at = cycle;
    $display("REQ latency, port to slice: %0d cycles", seen_at - sent_at);
    if (seen_at - sent_at != 4) begin
      fail($sformatf("REQ latency %0d cycles, 4 expected", seen_at - sent_at));
    end
    wait_cycles(4);

    // RDAT: from the first cycle of pending in the router's register, the
    // cycle in which beat 0 is written, to the agent's valid, with the
    // slice's grant register
    @(negedge clk);
    begin
      rdat_t line;
      line = '0;
      line.slice = slice_id_t'(NUM_SLICES - 1);
      line.data = 256'hABCD;
      sent_at = add_line(NUM_SLICES - 1, LatencyCore, line);
    end
    while (cycle < sent_at) begin
      @(negedge clk);
    end
    while (!rdat_valid[LatencyCore]) begin
      @(negedge clk);
    end
    seen_at = cycle;
    $display("RDAT latency, pending to agent valid: %0d cycles", seen_at - sent_at);
    if (seen_at - sent_at != 4) begin
      fail($sformatf("RDAT latency %0d cycles, 4 expected", seen_at - sent_at));
    end
    drain(100);
  endtask

  // Late joiner: lines for one agent turn pending in a quiet slice while the
  // other slices keep the RDAT frames busy toward the other agents. Wherever
  // the pending bit rises in a frame, the line reaches its agent in the
  // unloaded latency.
  task automatic test_late_join();
    int unsigned sent_at, seen_at, latency, worst, second_cycle_samples;
    set_random_traffic();
    req_rate = 0;
    wdat_rate = 0;
    srsp_rate = 0;
    rsp_rate = 0;
    snp_rate = 0;
    rdat_rate = 50;
    atomic_lines = 0;
    agent_ready_rate = 100;
    slice_ready_rate = 100;
    quiet_slice = NUM_SLICES - 1;
    quiet_agent = LatencyCore;
    start(10);
    traffic_on = 1;
    wait_cycles(200);

    worst = 0;
    second_cycle_samples = 0;
    for (int unsigned k = 0; k < 20; k++) begin
      @(negedge clk);
      begin
        rdat_t line;
        line = '0;
        line.slice = slice_id_t'(quiet_slice);
        line.data = 256'(k);
        sent_at = add_line(quiet_slice, LatencyCore, line);
      end
      while (cycle < sent_at) begin
        @(negedge clk);
      end
      // Only counts the case; the latency is checked against the fixed figure
      if (dut.u_rdat.u_wavefront.second_q) begin
        second_cycle_samples++;
      end
      while (!rdat_valid[LatencyCore]) begin
        @(negedge clk);
      end
      seen_at = cycle;
      latency = seen_at - sent_at;
      if (latency > worst) begin
        worst = latency;
      end
      if (latency != 4) begin
        fail($sformatf("RDAT line %0d took %0d cycles beside busy slices, 4 expected", k, latency));
      end
      wait_cycles($urandom_range(12, 5));
    end
    $display(
        "RDAT latency, pending to agent valid beside busy slices: worst %0d cycles, %0d of 20 lines pending first in a frame's second cycle",
        worst, second_cycle_samples);
    if (second_cycle_samples == 0) begin
      fail("no line turned pending in the second cycle of a frame");
    end
    drain(2000);
  endtask

  // Early pending: a slice raises pending in the cycle before beat 0 of a
  // line is written, and a second line for the same agent follows at
  // different distances. The first grant comes in the cycle after the write,
  // never before it, and the second never in the cycle after the first,
  // whatever the stale pending of that cycle shows. The first half of the
  // trials runs in an idle router, the second beside other slices that keep
  // the frames busy toward the other agents.
  task automatic test_rdat_pending();
    int unsigned trials, second_cycle_writes;
    int unsigned nearest[6], farthest[6];
    set_random_traffic();
    req_rate = 0;
    wdat_rate = 0;
    srsp_rate = 0;
    rsp_rate = 0;
    snp_rate = 0;
    rdat_rate = 50;
    agent_ready_rate = 100;
    slice_ready_rate = 100;
    quiet_slice = NUM_SLICES - 1;
    quiet_agent = LatencyCore;
    start(10);
    wait_cycles(20);

    trials = 0;
    second_cycle_writes = 0;
    for (int gap = 0; gap < 6; gap++) begin
      nearest[gap]  = '1;
      farthest[gap] = 0;
    end
    for (int unsigned k = 0; k < 120; k++) begin
      int unsigned s, a, gap, announced, grants[$];
      rdat_t line;
      if (k < 60) begin
        s = $urandom_range(NUM_SLICES - 1, 0);
        a = $urandom_range(NUM_AGENTS - 1, 0);
      end else begin
        s = quiet_slice;
        a = quiet_agent;
        if (k == 60) begin
          traffic_on = 1;
          wait_cycles(200);
        end
      end
      gap = k % 6;
      line = '0;
      line.slice = slice_id_t'(s);

      @(negedge clk);
      announced = cycle;
      for (int unsigned t = 0; t < 24; t++) begin
        for (int unsigned n = 0; n < 2; n++) begin
          if (t == (n == 0 ? 0 : gap)) begin
            line.data = 256'({k, n});
            line.last = chance(20);
            void'(add_line(s, a, line));
          end
        end
        if (t == 2 && dut.u_rdat.u_wavefront.second_q) begin
          second_cycle_writes++;
        end
        for (int unsigned o = 0; o < NUM_SLICES; o++) begin
          if (slice_rdat_grant[o].valid && (o == s) != (int'(slice_rdat_grant[o].agent) == a)) begin
            fail($sformatf(
                 "RDAT grant to slice %0d for agent %0d, no line was queued there",
                 o,
                 slice_rdat_grant[o].agent
                 ));
          end
        end
        if (slice_rdat_grant[s].valid && int'(slice_rdat_grant[s].agent) == a) begin
          grants.push_back(t);
        end
        @(negedge clk);
      end
      trials++;

      // Beat 0 of the first line is written at t = 2 and of the second at gap + 2
      if (grants.size() != 2) begin
        fail($sformatf(
             "%0d RDAT grants to slice %0d for agent %0d from cycle %0d, 2 expected",
             grants.size(),
             s,
             a,
             announced
             ));
        continue;
      end
      if (grants[0] < 2) begin
        fail($sformatf(
             "RDAT grant to slice %0d for agent %0d in cycle %0d, before beat 0 in %0d",
             s,
             a,
             announced + grants[0],
             announced + 2
             ));
      end else if (grants[0] != 3) begin
        fail($sformatf(
             "idle RDAT grant to slice %0d for agent %0d %0d cycles after beat 0 was written, 1 expected",
             s,
             a,
             grants[0] - 2
             ));
      end
      if (grants[1] < grants[0] + 2) begin
        fail($sformatf(
             "RDAT grants to slice %0d for agent %0d in cycles %0d and %0d",
             s,
             a,
             announced + grants[0],
             announced + grants[1]
             ));
      end
      if (grants[1] < gap + 2) begin
        fail($sformatf(
             "RDAT grant to slice %0d for agent %0d in cycle %0d, before beat 0 in %0d",
             s,
             a,
             announced + grants[1],
             announced + gap + 2
             ));
      end
      if (grants[1] - grants[0] < nearest[gap]) nearest[gap] = grants[1] - grants[0];
      if (grants[1] - grants[0] > farthest[gap]) farthest[gap] = grants[1] - grants[0];
      wait_cycles($urandom_range(3, 0));
    end

    for (int gap = 0; gap < 6; gap++) begin
      $display(
          "RDAT pending, second line written %0d cycles after the first: granted %0d to %0d cycles after it",
          gap, nearest[gap], farthest[gap]);
    end
    $display("RDAT pending: %0d trials, %0d with the first write in a frame's second cycle",
             trials, second_cycle_writes);
    if (second_cycle_writes == 0 || second_cycle_writes == trials) begin
      fail("the first writes did not fall in both cycles of a frame");
    end
    drain(200);
  endtask

  // Saturation: every core sends whenever it holds a credit, uniform over slices
  task automatic test_saturate_req();
    int unsigned window;
    int unsigned start_count[NUM_AGENTS];
    real worst, rates[$];
    set_random_traffic();
    wdat_rate = 0;
    srsp_rate = 0;
    rdat_rate = 0;
    rsp_rate = 0;
    snp_rate = 0;
    io_traffic = 0;
    saturate_req = 1;
    agent_ready_rate = 100;
    slice_ready_rate = 100;
    tracker_limit = 16;
    hold_min = 12;
    hold_max = 12;
    issue_rate = 100;
    start(10);
    traffic_on = 1;
    wait_cycles(500);
    for (int a = 0; a < NUM_AGENTS; a++) begin
      start_count[a] = sent_req[a];
    end
    window = traffic_cycles;
    wait_cycles(window);
    for (int a = 0; a < Cores; a++) begin
      rates.push_back(real'(sent_req[a] - start_count[a]) / real'(window));
    end
    worst = lowest_rate("REQ saturation: lowest core", "requests", "core", rates, window);
    if (worst < 0.9) begin
      fail($sformatf("REQ throughput %.3f is below 0.9 requests a cycle", worst));
    end
    drain(2000);
  endtask

  // Saturation: every slice keeps its response queue full, uniform over cores
  task automatic test_saturate_rdat();
    int unsigned window;
    int unsigned start_count[NUM_AGENTS];
    real worst, rates[$];
    set_random_traffic();
    req_rate = 0;
    wdat_rate = 0;
    srsp_rate = 0;
    rsp_rate = 0;
    snp_rate = 0;
    atomic_lines = 0;
    saturate_rdat = 1;
    agent_ready_rate = 100;
    slice_ready_rate = 100;
    start(10);
    traffic_on = 1;
    wait_cycles(500);
    for (int a = 0; a < NUM_AGENTS; a++) begin
      start_count[a] = got_rdat_beats[a];
    end
    window = traffic_cycles;
    wait_cycles(window);
    for (int a = 0; a < Cores; a++) begin
      rates.push_back(real'(got_rdat_beats[a] - start_count[a]) / real'(window));
    end
    worst = lowest_rate("RDAT saturation: lowest core", "beats", "core", rates, window);
    if (worst < 0.9) begin
      fail($sformatf("RDAT throughput %.3f is below 0.9 beats a cycle", worst));
    end
    drain(2000);
  endtask

  // Cycle watchdog
  int unsigned watchdog_limit;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("TEST %s FAIL (watchdog at cycle %0d)", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    cycle = 0;
    errors = 0;
    serial = 0;
    traffic_on = 0;
    stalled_agent = -1;
    blocked_slice = -1;
    tracker_limit = 16;
    issue_rate = 100;
    hold_min = 1;
    hold_max = 20;
    req_valid = '0;
    wdat_valid = '0;
    srsp_valid = '0;
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "random";
    end
    if (!$value$plusargs("CYCLES=%d", traffic_cycles)) begin
      traffic_cycles = 3000;
    end
    watchdog_limit = traffic_cycles + 20000;

    case (test_name)
      "random": test_random();
      "reset": test_reset();
      "latency": test_latency();
      "late_join": test_late_join();
      "rdat_pending": test_rdat_pending();
      "stall": test_stall();
      "saturate_req": test_saturate_req();
      "saturate_rdat": test_saturate_rdat();
      "missing": test_missing();
      "slice_fifo": test_slice_fifo();
      "slice_cap": test_slice_cap();
      "slice_stream": test_slice_stream();
      "slice_rate": test_slice_rate();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    begin
      int unsigned requests, beats;
      requests = 0;
      beats = 0;
      for (int s = 0; s < NUM_SLICES; s++) requests += got_req[s];
      for (int a = 0; a < NUM_AGENTS; a++) beats += got_rdat_beats[a];
      $display("Delivered: %0d REQ, %0d WDAT, %0d SRSP, %0d RDAT beats, %0d RSP, %0d SNP",
               requests, total_wdat, total_srsp, beats, total_rsp, total_snp);
      $display("Withdrawn: %0d SNP, %0d of them granted on a stale pending bit", total_withdrawn,
               total_stale_grants);
    end
    if (errors == 0) begin
      $display("TEST %s PASS (%0d agents, %0d slices, %0d cycles)", test_name, NUM_AGENTS,
               NUM_SLICES, cycle);
      $finish;
    end else begin
      $display("TEST %s FAIL (%0d errors)", test_name, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
