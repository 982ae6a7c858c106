// Directory decision for one lookup pass
//
// Given the request and the hit way's entry, this decides what the slice
// grants, whom it snoops, where the data comes from and the directory entry
// the lookup pass writes. Where the final entry depends on snoop answers, the
// entry written here assumes every snooped core keeps what SnpShared leaves
// it, and the tracker corrects it with a completion pass.

`include "smn_assert.svh"

module smn_dir_decide
  import smn_pkg::*;
  import smn_slice_pkg::*;
(
    input  opcode_e     opcode_i,
    input  agent_id_t   agent_i,
    input  class_id_t   cls_i,
    input  logic        hit_i,
    input  dir_entry_t  entry_i,
    input  logic        set_has_tag_error_i,
    input  logic        illegal_i = 1'b0,
    output dir_action_t action_o
);

  // Requester and holders
  logic      is_core;
  core_vec_t requester_bit;
  core_vec_t others;
  logic      requester_holds;
  logic      requester_owns;
  logic      other_owns;

  assign is_core = (agent_i < AgentW'(NumCores));
  assign requester_bit = is_core ? (core_vec_t'(1) << agent_i[CoreW-1:0]) : '0;
  assign others = entry_i.core_valid & ~requester_bit;
  assign requester_holds = hit_i && |(entry_i.core_valid & requester_bit);
  assign requester_owns = hit_i && is_core && entry_i.owner_valid
      && (entry_i.owner == agent_i[CoreW-1:0]);
  assign other_owns = hit_i && entry_i.owner_valid && !requester_owns;

  // Request classes
  logic core_only;
  logic illegal;
  logic unique_read;

  assign core_only = (opcode_i == OpReadShared) || (opcode_i == OpReadUnique)
      || (opcode_i == OpCleanUnique) || (opcode_i == OpEvictClean)
      || (opcode_i == OpWriteBackDirty);

  // Reserved opcodes, and opcodes the port may not send: the I/O agent holds
  // no private copies and only it stashes. Fields the pass does not carry,
  // such as the core ID, were checked at allocation and arrive as illegal_i.
  assign illegal = illegal_i || (opcode_i > OpAtomic) || (core_only && !is_core)
      || ((opcode_i == OpWriteStash) && is_core);

  // CleanUnique from a core whose bit is clear needs the data
  assign unique_read = (opcode_i == OpReadUnique)
      || ((opcode_i == OpCleanUnique) && !requester_holds);

  // Fill entry of a miss
  dir_entry_t fill_entry;

  always_comb begin
    fill_entry = '0;
    fill_entry.tag = entry_i.tag;
    fill_entry.state = LlcClean;
    fill_entry.cls = cls_i;
  end

  always_comb begin
    action_o = '0;
    action_o.err = ErrNone;
    action_o.snoop_kind = SnpInvalidate;
    action_o.grant = PrivI;
    action_o.new_entry = entry_i;

    if (illegal) begin
      action_o.error = 1'b1;
      action_o.err = ErrProtocol;
      action_o.send_comp = 1'b1;

    end else if (!hit_i && set_has_tag_error_i) begin
      // The missing line may be the one in the lost way
      action_o.error = 1'b1;
      action_o.err = ErrTag;
      action_o.send_comp = 1'b1;

    end else begin
      case (opcode_i)
        OpReadShared: begin
          action_o.grant = PrivS;
          action_o.expect_ack = 1'b1;
          action_o.write_way = 1'b1;
          if (!hit_i) begin
            action_o.allocate = 1'b1;
            action_o.read_memory = 1'b1;
            action_o.new_entry = fill_entry;
            action_o.new_entry.core_valid = requester_bit;
          end else begin
            action_o.new_entry.core_valid = entry_i.core_valid | requester_bit;
            action_o.new_entry.owner_valid = 1'b0;
            action_o.new_entry.cls = cls_i;
            if (other_owns) begin
              action_o.snoop = 1'b1;
              action_o.snoop_kind = SnpShared;
              action_o.snoop_mask = core_vec_t'(1) << entry_i.owner;
            end else begin
              action_o.read_array = 1'b1;
            end
          end
        end

        OpReadUnique, OpCleanUnique: begin
          action_o.grant = PrivE;
          action_o.expect_ack = 1'b1;
          action_o.write_way = 1'b1;
          if (!hit_i) begin
            action_o.allocate = 1'b1;
            action_o.read_memory = 1'b1;
            action_o.new_entry = fill_entry;
          end else begin
            action_o.new_entry.cls = cls_i;
            action_o.snoop = |others;
            action_o.snoop_kind = SnpInvalidate;
            action_o.snoop_mask = others;
            // Data waits for the invalidations, so the tracker reads the
            // array itself after them
            action_o.read_array = unique_read && !(|others);
            action_o.send_comp = !unique_read;
          end
          action_o.new_entry.core_valid = requester_bit;
          action_o.new_entry.owner_valid = 1'b1;
          action_o.new_entry.owner = agent_i[CoreW-1:0];
        end

        OpReadOnce: begin
          action_o.grant = PrivI;
          action_o.write_way = 1'b1;
          if (!hit_i) begin
            action_o.allocate = 1'b1;
            action_o.read_memory = 1'b1;
            action_o.new_entry = fill_entry;
          end else if (other_owns) begin
            action_o.snoop = 1'b1;
            action_o.snoop_kind = SnpShared;
            action_o.snoop_mask = core_vec_t'(1) << entry_i.owner;
            action_o.new_entry.owner_valid = 1'b0;
          end else begin
            action_o.read_array = 1'b1;
          end
        end

        OpEvictClean: begin
          action_o.send_comp = 1'b1;
          if (requester_holds) begin
            action_o.write_way = 1'b1;
            action_o.new_entry.core_valid = others;
            action_o.new_entry.owner_valid = entry_i.owner_valid && !requester_owns;
          end
        end

        OpWriteBackDirty: begin
          if (requester_owns) begin
            action_o.want_wdat = 1'b1;
            action_o.write_way = 1'b1;
            action_o.new_entry.state = LlcDirty;
            action_o.new_entry.core_valid = others;
            action_o.new_entry.owner_valid = 1'b0;
          end else begin
            // A snoop took the data first, the agent drops its copy
            action_o.send_comp = 1'b1;
          end
        end

        // The stash replaces the whole line, so holders lose their copies
        // and any data they send is dropped
        OpWriteStash: begin
          action_o.want_wdat = 1'b1;
          action_o.write_way = 1'b1;
          if (!hit_i) begin
            action_o.allocate  = 1'b1;
            action_o.new_entry = fill_entry;
          end else begin
            action_o.snoop = |entry_i.core_valid;
            action_o.snoop_kind = SnpInvalidate;
            action_o.snoop_mask = entry_i.core_valid;
            action_o.new_entry.core_valid = '0;
            action_o.new_entry.owner_valid = 1'b0;
            action_o.new_entry.cls = cls_i;
          end
          action_o.new_entry.state = LlcDirty;
        end

        // The tracker writes the final state after the memory write
        OpCleanShared: begin
          action_o.send_comp = 1'b1;
          if (hit_i) begin
            action_o.write_memory = 1'b1;
            if (entry_i.owner_valid) begin
              action_o.write_way = 1'b1;
              action_o.snoop = 1'b1;
              action_o.snoop_kind = SnpShared;
              action_o.snoop_mask = core_vec_t'(1) << entry_i.owner;
              action_o.new_entry.owner_valid = 1'b0;
            end
          end
        end

        OpCleanInvalid: begin
          action_o.send_comp = 1'b1;
          if (hit_i) begin
            action_o.write_memory = 1'b1;
            action_o.snoop = |entry_i.core_valid;
            action_o.snoop_kind = SnpInvalidate;
            action_o.snoop_mask = entry_i.core_valid;
          end
        end

        OpAtomic: begin
          action_o.want_wdat = 1'b1;
          action_o.write_way = 1'b1;
          if (!hit_i) begin
            action_o.allocate = 1'b1;
            action_o.read_memory = 1'b1;
            action_o.new_entry = fill_entry;
          end else begin
            action_o.snoop = |entry_i.core_valid;
            action_o.snoop_kind = SnpInvalidate;
            action_o.snoop_mask = entry_i.core_valid;
            action_o.new_entry.core_valid = '0;
            action_o.new_entry.owner_valid = 1'b0;
          end
          action_o.new_entry.state = LlcDirty;
        end

        default: begin
          action_o.error = 1'b1;
          action_o.err = ErrProtocol;
          action_o.send_comp = 1'b1;
        end
      endcase
    end
  end

  // Invariants of the decision
`ifndef SYNTHESIS
  // A core's own CleanShared, CleanInvalid or Atomic snoops it like any holder
  logic snoops_requester;
  assign snoops_requester = opcode_i inside {OpCleanShared, OpCleanInvalid, OpAtomic};

  logic entry_consistent;
  assign entry_consistent = !hit_i || !entry_i.owner_valid
      || entry_i.core_valid == (core_vec_t'(1) << entry_i.owner);

  always_comb begin
    if (!$isunknown({opcode_i, agent_i, hit_i, set_has_tag_error_i, illegal_i})) begin
      OneDataSource :
      assert final (!(action_o.read_array && action_o.read_memory))
      else $error("array and memory both read");
      AllocateOnlyOnMiss :
      assert final (!(action_o.allocate && hit_i))
      else $error("allocation on a hit");
      ErrorHasNoEffect :
      assert final (!action_o.error || !(action_o.allocate || action_o.write_way
          || action_o.snoop || action_o.read_array || action_o.read_memory))
      else $error("error decision with side effects");
      IllegalRefused :
      assert final (!illegal_i || (action_o.error && action_o.err == ErrProtocol))
      else $error("marked request not refused");
      SnoopNotRequester :
      assert final (!action_o.snoop || (action_o.snoop_mask != '0 && (snoops_requester
          || (action_o.snoop_mask & requester_bit) == '0)))
      else $error("snoop mask empty or names the requester");
      OwnerIsOnlyHolder :
      assert final (!entry_consistent || !action_o.write_way || !action_o.new_entry.owner_valid
          || action_o.new_entry.core_valid == (core_vec_t'(1) << action_o.new_entry.owner))
      else $error("owner is not the only holder");
    end
  end
`endif

endmodule
