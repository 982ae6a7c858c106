// Helpers shared by the slice arbiter and its input buffer

package smn_arb_pkg;

  import smn_pkg::*;
  import smn_slice_pkg::*;

  // Passes in T1 to T4, whose sets and banks stage A must avoid
  localparam int unsigned InFlight = 4;

  function automatic agent_vec_t agent_onehot(agent_id_t agent);
    agent_vec_t onehot;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      onehot[a] = agent == agent_id_t'(a);
    end
    return onehot;
  endfunction

  function automatic logic set_blocked(set_t set, logic [InFlight-1:0] valid,
                                       set_t [InFlight-1:0] sets);
    logic blocked;
    blocked = 1'b0;
    for (int unsigned k = 0; k < InFlight; k++) begin
      blocked |= valid[k] && sets[k] == set;
    end
    // The oldest of them writes its row while this pass reads
    blocked |= valid[InFlight-1] && sets[InFlight-1][1:0] == set[1:0];
    return blocked;
  endfunction

  // Blocked next cycle by the passes now in T1 to T3, which will then be in
  // T2 to T4; only the pass issued this cycle is left to compare next cycle
  function automatic logic blocked_later(set_t set, logic [InFlight-1:0] valid,
                                         set_t [InFlight-1:0] sets);
    logic blocked;
    blocked = 1'b0;
    for (int unsigned k = 0; k < InFlight - 1; k++) begin
      blocked |= valid[k] && sets[k] == set;
    end
    blocked |= valid[InFlight-2] && sets[InFlight-2][1:0] == set[1:0];
    return blocked;
  endfunction

  // Agents whose response-line room a request may use: its own and, for a
  // WriteStash, its stash target. The opcode alone decides, because the
  // router cannot tell which requests will return data.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic agent_vec_t line_agents(slice_req_t request);
    agent_vec_t agents;
    agents = agent_onehot(request.agent);
    if (request.req.opcode == OpWriteStash) begin
      agents |= agent_onehot(agent_id_t'(request.req.stash_target));
    end
    return agents;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
