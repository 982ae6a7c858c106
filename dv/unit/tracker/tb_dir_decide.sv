// Directory decision against the reference rules, random and corner inputs

module tb_dir_decide;
  import smn_pkg::*;
  import smn_slice_pkg::*;

  `include "tb_ref.svh"

  localparam int unsigned Rounds = 200000;

  opcode_e     opcode;
  agent_id_t   agent;
  class_id_t   cls;
  logic        hit;
  dir_entry_t  entry;
  logic        tag_error;
  logic        marked;
  dir_action_t action;

  smn_dir_decide u_dut (
    .opcode_i           (opcode),
    .agent_i            (agent),
    .cls_i              (cls),
    .hit_i              (hit),
    .entry_i            (entry),
    .set_has_tag_error_i(tag_error),
    .illegal_i          (marked),
    .action_o           (action)
  );

  int unsigned errors;
  int unsigned checks;
  int unsigned seen[16];
  int unsigned marked_seen;


  // A directory entry that keeps the owner rule: an owner is the only holder
  function automatic dir_entry_t random_entry();
    dir_entry_t result;
    result = '0;
    result.tag = tag_t'({$urandom, $urandom});
    result.state = llc_state_e'($urandom_range(1, 2));
    result.cls = class_id_t'($urandom);
    result.rrpv = rrpv_t'($urandom);
    case ($urandom_range(0, 3))
      0: result.core_valid = '0;
      1: begin
        result.owner = core_id_t'($urandom);
        result.owner_valid = 1;
        result.core_valid = core_vec_t'(1) << result.owner;
      end
      default: result.core_valid = core_vec_t'($urandom) & core_vec_t'($urandom);
    endcase
    return result;
  endfunction

  function automatic void compare(dir_action_t expected);
    bit bad;
    dir_entry_t expected_entry;
    dir_entry_t actual_entry;
    bad = 0;
    checks++;
    expected_entry = expected.new_entry;
    actual_entry = action.new_entry;
    // The tag pipe fills the tag and the RRPV
    expected_entry.tag = '0;
    expected_entry.rrpv = '0;
    actual_entry.tag = '0;
    actual_entry.rrpv = '0;
    if (action.write_way !== expected.write_way) bad = 1;
    if (expected.write_way && actual_entry !== expected_entry) bad = 1;
    if (action.allocate !== expected.allocate) bad = 1;
    if (action.error !== expected.error) bad = 1;
    if (expected.error && action.err !== expected.err) bad = 1;
    if (action.snoop !== expected.snoop) bad = 1;
    if (expected.snoop && (action.snoop_kind !== expected.snoop_kind
                           || action.snoop_mask !== expected.snoop_mask)) bad = 1;
    if (action.read_array !== expected.read_array) bad = 1;
    if (action.read_memory !== expected.read_memory) bad = 1;
    if (action.want_wdat !== expected.want_wdat) bad = 1;
    if (action.grant !== expected.grant) bad = 1;
    if (action.send_comp !== expected.send_comp) bad = 1;
    if (action.expect_ack !== expected.expect_ack) bad = 1;
    if (action.write_memory !== expected.write_memory) bad = 1;
    if (bad) begin
      errors++;
      if (errors <= 10) begin
        $display("MISMATCH op=%s agent=%0d hit=%0d tag_error=%0d marked=%0d entry=%p",
                 opcode.name(), agent, hit, tag_error, marked, entry);
        $display("  expected %p", expected);
        $display("  actual   %p", action);
      end
    end
  endfunction

  initial begin
    errors = 0;
    checks = 0;
    marked_seen = 0;
    for (int round = 0; round < Rounds; round++) begin
      opcode = opcode_e'($urandom_range(0, 15));
      agent = ($urandom_range(0, 7) == 0) ? agent_id_t'(IoAgent) : agent_id_t'($urandom_range(0, 15));
      cls = class_id_t'($urandom);
      hit = $urandom_range(0, 2) != 0;
      tag_error = $urandom_range(0, 5) == 0;
      marked = $urandom_range(0, 9) == 0;
      entry = random_entry();
      // Bias toward the requester holding or owning the line
      if (hit && agent < NumCores && $urandom_range(0, 2) == 0) begin
        if ($urandom_range(0, 1) == 0) begin
          entry.owner_valid = 1;
          entry.owner = agent[CoreW-1:0];
          entry.core_valid = core_vec_t'(1) << agent[CoreW-1:0];
        end else if (!entry.owner_valid) begin
          entry.core_valid |= core_vec_t'(1) << agent[CoreW-1:0];
        end
      end
      #1;
      compare(ref_decide(opcode, agent, cls, hit, entry, tag_error, marked));
      seen[opcode]++;
      if (marked && opcode <= OpAtomic) marked_seen++;
    end
    if (marked_seen == 0) begin
      $display("FAIL no marked pass of a legal opcode tried");
      errors++;
    end
    for (int op = 0; op < 16; op++) begin
      if (seen[op] == 0) begin
        $display("FAIL opcode %0d never tried", op);
        errors++;
      end
    end
    if (errors == 0) begin
      $display("PASS tb_dir_decide: %0d decisions checked", checks);
    end else begin
      $error("FAIL tb_dir_decide: %0d of %0d decisions wrong", errors, checks);
    end
    $finish;
  end

endmodule
