// Reference directory rules and data patterns of the tracker testbenches

`ifndef TB_REF_SVH
`define TB_REF_SVH

function automatic core_vec_t ref_core_bit(agent_id_t agent);
  return (agent < AgentW'(NumCores)) ? core_vec_t'(1) << agent[CoreW-1:0] : '0;
endfunction

// What the slice must decide for one request, written from the protocol
// rules: grants, snoops, data source and the entry the lookup writes. A
// marked pass carries a request whose core ID is not its core port's.
function automatic dir_action_t ref_decide(opcode_e opcode, agent_id_t agent, class_id_t cls,
                                           bit hit, dir_entry_t entry, bit tag_error,
                                           bit marked);
  dir_action_t action;
  bit          from_core;
  core_vec_t   mine;
  core_vec_t   others;
  bit          holds;
  bit          owns;
  bit          other_owner;
  bit          needs_data;

  from_core = agent < AgentW'(NumCores);
  mine = ref_core_bit(agent);
  others = entry.core_valid & ~mine;
  holds = hit && ((entry.core_valid & mine) != '0);
  owns = hit && from_core && entry.owner_valid && entry.owner == agent[CoreW-1:0];
  other_owner = hit && entry.owner_valid && !owns;

  action = '0;
  action.new_entry = entry;
  action.grant = PrivI;
  action.err = ErrNone;
  action.snoop_kind = SnpInvalidate;

  // Opcodes by port: cores send all but WriteStash, the I/O agent sends
  // ReadOnce, WriteStash, CleanShared, CleanInvalid and Atomic
  if (marked || int'(opcode) > 9 || (from_core && opcode == OpWriteStash)
      || (!from_core && !(opcode inside {OpReadOnce, OpWriteStash, OpCleanShared,
                                         OpCleanInvalid, OpAtomic}))) begin
    action.error = 1;
    action.err = ErrProtocol;
    action.send_comp = 1;
    return action;
  end
  if (!hit && tag_error) begin
    action.error = 1;
    action.err = ErrTag;
    action.send_comp = 1;
    return action;
  end

  case (opcode)
    OpReadShared: begin
      action.grant = PrivS;
      action.expect_ack = 1;
      action.write_way = 1;
      action.new_entry.cls = cls;
      if (!hit) begin
        action.allocate = 1;
        action.read_memory = 1;
        action.new_entry.state = LlcClean;
        action.new_entry.core_valid = mine;
        action.new_entry.owner_valid = 0;
        action.new_entry.owner = '0;
      end else begin
        action.new_entry.core_valid = entry.core_valid | mine;
        action.new_entry.owner_valid = 0;
        if (other_owner) begin
          action.snoop = 1;
          action.snoop_kind = SnpShared;
          action.snoop_mask = core_vec_t'(1) << entry.owner;
        end else begin
          action.read_array = 1;
        end
      end
    end
    OpReadUnique, OpCleanUnique: begin
      needs_data = (opcode == OpReadUnique) || !holds;
      action.grant = PrivE;
      action.expect_ack = 1;
      action.write_way = 1;
      action.new_entry.cls = cls;
      action.new_entry.core_valid = mine;
      action.new_entry.owner_valid = 1;
      action.new_entry.owner = agent[CoreW-1:0];
      if (!hit) begin
        action.allocate = 1;
        action.read_memory = 1;
        action.new_entry.state = LlcClean;
      end else begin
        action.snoop = others != '0;
        action.snoop_kind = SnpInvalidate;
        action.snoop_mask = others;
        action.read_array = needs_data && others == '0;
        action.send_comp = !needs_data;
      end
    end
    OpReadOnce: begin
      action.grant = PrivI;
      action.write_way = 1;
      if (!hit) begin
        action.allocate = 1;
        action.read_memory = 1;
        action.new_entry.state = LlcClean;
        action.new_entry.core_valid = '0;
        action.new_entry.owner_valid = 0;
        action.new_entry.owner = '0;
        action.new_entry.cls = cls;
      end else begin
        if (other_owner) begin
          action.snoop = 1;
          action.snoop_kind = SnpShared;
          action.snoop_mask = core_vec_t'(1) << entry.owner;
          action.new_entry.owner_valid = 0;
        end else begin
          action.read_array = 1;
        end
      end
    end
    OpEvictClean: begin
      action.send_comp = 1;
      if (holds) begin
        action.write_way = 1;
        action.new_entry.core_valid = others;
        if (owns) action.new_entry.owner_valid = 0;
      end
    end
    OpWriteBackDirty: begin
      if (owns) begin
        action.want_wdat = 1;
        action.write_way = 1;
        action.new_entry.state = LlcDirty;
        action.new_entry.core_valid = others;
        action.new_entry.owner_valid = 0;
      end else begin
        action.send_comp = 1;
      end
    end
    // WriteStash: the line is replaced, every holder is invalidated and the
    // offer to the target follows later
    OpWriteStash: begin
      action.want_wdat = 1;
      action.write_way = 1;
      action.new_entry.state = LlcDirty;
      action.new_entry.core_valid = '0;
      action.new_entry.owner_valid = 0;
      action.new_entry.cls = cls;
      if (!hit) begin
        action.allocate = 1;
        action.new_entry.owner = '0;
      end else if (entry.core_valid != '0) begin
        action.snoop = 1;
        action.snoop_kind = SnpInvalidate;
        action.snoop_mask = entry.core_valid;
      end
    end
    // CleanShared: the owner is asked for its data and kept if it answers S
    OpCleanShared: begin
      action.send_comp = 1;
      action.write_memory = hit;
      if (hit && entry.owner_valid) begin
        action.write_way = 1;
        action.snoop = 1;
        action.snoop_kind = SnpShared;
        action.snoop_mask = core_vec_t'(1) << entry.owner;
        action.new_entry.owner_valid = 0;
      end
    end
    // CleanInvalid: every holder goes, the requester included
    OpCleanInvalid: begin
      action.send_comp = 1;
      action.write_memory = hit;
      if (hit && entry.core_valid != '0) begin
        action.snoop = 1;
        action.snoop_kind = SnpInvalidate;
        action.snoop_mask = entry.core_valid;
      end
    end
    // Atomic: runs in the slice with no private copy left
    OpAtomic: begin
      action.want_wdat = 1;
      action.write_way = 1;
      action.new_entry.state = LlcDirty;
      action.new_entry.core_valid = '0;
      action.new_entry.owner_valid = 0;
      if (!hit) begin
        action.allocate = 1;
        action.read_memory = 1;
        action.new_entry.owner = '0;
        action.new_entry.cls = cls;
      end else if (entry.core_valid != '0) begin
        action.snoop = 1;
        action.snoop_kind = SnpInvalidate;
        action.snoop_mask = entry.core_valid;
      end
    end
    default: begin
      action.error = 1;
      action.err = ErrProtocol;
      action.send_comp = 1;
    end
  endcase
  return action;
endfunction

// Data patterns: memory, a core's snoop data and a core's write data
function automatic beat_t ref_mem_beat(line_addr_t line, bit beat);
  return {8{line[31:0] ^ (beat ? 32'h5A5A_0001 : 32'h0F0F_0000)}};
endfunction

function automatic beat_t ref_snoop_beat(line_addr_t line, core_id_t core, bit beat);
  return {8{line[31:0] ^ {4'hC, core, 23'h0, beat}}};
endfunction

function automatic beat_t ref_wdat_beat(line_addr_t line, bit beat);
  return {8{~line[31:0] ^ {31'h0, beat}}};
endfunction

`endif
