// Monitor testbench: register map, configuration timing, counts, flush, error log and injection

module tb_monitor;
  import smn_pkg::*;
  import smn_slice_pkg::*;

  parameter int unsigned NUM_SLICES = 16;
  parameter int unsigned SETS = 2048;
  parameter int unsigned TRACKERS = 48;

  // Register values and timing
  localparam int unsigned SpecConfigDelay = 4;
  localparam logic [31:0] SpecId = 32'h534D_4E01;
  localparam logic [15:0] SpecSeedReset = 16'hACE1;
  localparam logic [15:0] SpecWayMaskReset = 16'hFFFF;
  localparam logic [4:0] SpecQuotaReset = 5'd16;
  localparam logic [5:0] SpecLimitReset = 6'd16;
  localparam logic [15:0] SpecTimeoutReset = 16'd4096;
  localparam logic [31:0] SpecScrubReset = 32'h00FF_0000;
  localparam logic [31:0] SpecWindowLengthReset = 32'hFFFF_FFFF;

  // RegErrInject: defined fields, and the code word widths that bound BIT
  localparam logic [31:0] SpecInjectFields = 32'h0007_7F7F;
  localparam int unsigned SpecDataCodeW = 72;
  localparam int unsigned SpecTagEntryW = 40 - ((NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 0)
      - $clog2(SETS) + 29;
  localparam int unsigned SpecTagCodeW = SpecTagEntryW + ((SpecTagEntryW <= 57) ? 7 : 8);

  // Victim selection loads cfg_i into a register that a pass reads on
  // entering T3, so cfg_o must change one cycle before the pass that sees it
  localparam int unsigned SliceSampleStages = 1;
  localparam int unsigned CfgLag = SpecConfigDelay - SliceSampleStages;

  // Victim events reach the monitor from a flop at each slice's output, one
  // cycle after the victim choice commits, and are counted two cycles later
  localparam int unsigned CountLag = 2;

  // The error log and the corrected counts have no stated latency, so reads
  // of them wait this long after the last event
  localparam int unsigned SettlePeriods = 8;

  localparam int unsigned History = 16;
  localparam int unsigned MaxPeriods = 400_000;
  localparam int unsigned MaxMessages = 40;

  // ---------------------------------------------------------------------
  // Clock, reset and bookkeeping
  // ---------------------------------------------------------------------

  // Reset falls from X at time 0, so every flop resets before the first edge
  logic clk = 1'b0;
  logic rst_n;

  always #1 clk = ~clk;

  int unsigned period = 0;
  int unsigned errors = 0;
  int unsigned test_start_errors;
  string test_name = "setup";
  int unsigned tests_failed = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MaxMessages) begin
      $display("ERROR period %0d [%s]: %s", period, test_name, message);
    end
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    test_start_errors = errors;
  endtask

  task automatic end_test();
    if (errors == test_start_errors) begin
      $display("TEST %s PASS", test_name);
    end else begin
      $display("TEST %s FAIL (%0d errors)", test_name, errors - test_start_errors);
      tests_failed++;
    end
  endtask

  always @(posedge clk) begin
    if (period >= MaxPeriods) begin
      $display("TEST %s FAIL (watchdog at %0d periods)", test_name, period);
      $fatal(1, "watchdog");
    end
  end

  // ---------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic [NUM_SLICES-1:0] init_done = '0;
  slice_cfg_t [NUM_SLICES-1:0] cfg;
  slice_inject_t [NUM_SLICES-1:0] inject;
  logic [NUM_SLICES-1:0] maint_valid;
  logic [NUM_SLICES-1:0] maint_ready = '0;
  maint_done_t [NUM_SLICES-1:0] maint_done = '0;
  maint_req_t [NUM_SLICES-1:0] maint;
  victim_event_t [NUM_SLICES-1:0] selector_event;
  victim_event_t [NUM_SLICES-1:0] victim_event = '0;
  error_event_t [NUM_SLICES-1:0] error_event = '0;
  route_error_t route_error = '0;
  logic [NumCores-1:0] irq_core;
  logic irq_error;

  smn_monitor #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS),
      .TRACKERS  (TRACKERS)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (4'hF),
      .pprot_i       (3'b000),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .init_done_i   (init_done),
      .cfg_o         (cfg),
      .inject_o      (inject),
      .maint_valid_o (maint_valid),
      .maint_o       (maint),
      .maint_ready_i (maint_ready),
      .maint_done_i  (maint_done),
      .victim_event_i(victim_event),
      .error_event_i (error_event),
      .route_error_i (route_error),
      .irq_core_o    (irq_core),
      .irq_error_o   (irq_error)
  );

  // ---------------------------------------------------------------------
  // Victim selectors fed by cfg_o
  // ---------------------------------------------------------------------

  // Every way valid and unlocked, so the choice depends only on the mode,
  // the masks, the quotas and the LFSR. No pass commits, so the LFSR holds
  // the last seed loaded.
  typedef struct packed {
    logic [Ways-1:0][1:0] rrpv;
    logic [Ways-1:0][NumCores-1:0] core_valid;
    logic [Ways-1:0][3:0] cls;
    logic [4:0] agent;
    logic [3:0] requester_cls;
  } probe_t;

  probe_t [NUM_SLICES-1:0] probe_now;
  probe_t [NUM_SLICES-1:0] probe_history[History];
  logic probe_random = 1'b0;
  probe_t [NUM_SLICES-1:0] probe_directed = '0;

  logic [NUM_SLICES-1:0] victim_found;
  logic [NUM_SLICES-1:0] victim_park;
  way_t [NUM_SLICES-1:0] victim_way;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_victim
    rrpv_t     [Ways-1:0] rrpv_in;
    core_vec_t [Ways-1:0] core_valid_in;
    class_id_t [Ways-1:0] cls_in;
    rrpv_t     [Ways-1:0] rrpv_out;

    for (genvar w = 0; w < Ways; w++) begin : g_way
      assign rrpv_in[w] = probe_now[s].rrpv[w];
      assign core_valid_in[w] = probe_now[s].core_valid[w];
      assign cls_in[w] = probe_now[s].cls[w];
    end

    smn_victim_sel #(
        .SETS(SETS)
    ) u_victim (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .cfg_i       (cfg[s]),
        .pass_i      (1'b1),
        .stash_i     (1'b0),
        .valid_i     ('1),
        .free_i      ('0),
        .rrpv_i      (rrpv_in),
        .core_valid_i(core_valid_in),
        .way_cls_i   (cls_in),
        .locked_i    ('0),
        .agent_i     (probe_now[s].agent),
        .cls_i       (probe_now[s].requester_cls),
        .set_i       (set_t'(1)),
        .found_o     (victim_found[s]),
        .park_o      (victim_park[s]),
        .way_o       (victim_way[s]),
        .rrpv_o      (rrpv_out),
        .commit_i    (1'b0),
        .event_o     (selector_event[s])
    );
  end

  function automatic probe_t random_probe();
    probe_t probe;
    int unsigned other;
    probe.agent = 5'($urandom_range(NumAgents - 1, 0));
    probe.requester_cls = 4'($urandom_range(3, 0));
    other = (probe.agent + 1 + $urandom_range(14, 0)) % NumCores;
    for (int unsigned w = 0; w < Ways; w++) begin
      probe.rrpv[w] = 2'($urandom_range(3, 0));
      probe.cls[w]  = 4'($urandom_range(3, 0));
      randcase
        1: probe.core_valid[w] = '0;
        1: probe.core_valid[w] = (probe.agent < NumCores) ? core_vec_t'(1) << probe.agent : '0;
        1: probe.core_valid[w] = core_vec_t'(1) << other;
        1: probe.core_valid[w] = core_vec_t'($urandom_range(16'hFFFF, 1));
      endcase
    end
    return probe;
  endfunction

  always @(negedge clk) begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      probe_now[s] <= probe_random ? random_probe() : probe_directed[s];
    end
  end

  // Victim events. Classes 0 to 3 only, so several slices often meet in one
  // count.
  function automatic victim_event_t victim(int unsigned agent, int unsigned cls, victim_tier_e tier,
                                           core_vec_t holders);
    victim_event_t value;
    core_vec_t own;
    own = (agent < NumCores) ? core_vec_t'(1) << agent : '0;
    value.valid = 1'b1;
    value.tier = tier;
    value.agent = agent_id_t'(agent);
    value.cls = class_id_t'(cls);
    value.victim_core_valid = holders;
    value.cross_core = (holders & ~own) != '0;
    return value;
  endfunction

  function automatic victim_event_t random_victim();
    int unsigned agent;
    core_vec_t   holders;
    agent = $urandom_range(NumAgents - 1, 0);
    randcase
      1: holders = '0;
      1: holders = (agent < NumCores) ? core_vec_t'(1) << agent : '0;
      1: holders = core_vec_t'(1) << $urandom_range(NumCores - 1, 0);
      1: holders = core_vec_t'($urandom_range(16'hFFFF, 1));
    endcase
    return victim(agent, $urandom_range(3, 0), victim_tier_e'($urandom_range(3, 1)), holders);
  endfunction

  // Slices' side of the maintenance ports
  always @(negedge clk) begin
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      maint_ready[s] <= rst_n && $urandom_range(99, 0) < maint_ready_percent;
      if (rst_n && pending_done[s].size() != 0 && pending_done[s][0] <= period) begin
        void'(pending_done[s].pop_front());
        maint_done[s].valid <= 1'b1;
        maint_done[s].err   <= $urandom_range(99, 0) < done_error_percent;
      end else begin
        maint_done[s] <= '0;
      end
    end
  end

  bit events_random = 0;
  int unsigned events_percent = 50;

  always @(negedge clk) begin
    if (events_random) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        victim_event[s] <= ($urandom_range(99, 0) < events_percent) ? random_victim() : '0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------

  typedef enum int unsigned {
    MapId,
    MapStatus,
    MapSliceMode,
    MapLfsrSeed,
    MapWayMask,
    MapQuota,
    MapRandThresh,
    MapXcoreThresh,
    MapRandCount,
    MapXcoreCount,
    MapSwapSelect,
    MapSwapData,
    MapWindowLength,
    MapWindowSeq,
    MapIoIrqCore,
    MapCausedCount,
    MapReceivedCount,
    MapTrackerLimit,
    MapTimeout,
    MapScrubCtrl,
    MapFlushCtrl,
    MapFlushWay,
    MapFlushStartLo,
    MapFlushStartHi,
    MapFlushEndLo,
    MapFlushEndHi,
    MapFlushStatus,
    MapErrStatus,
    MapErrInfo,
    MapErrAddrLo,
    MapErrAddrHi,
    MapTagCorrCount,
    MapDataCorrCount,
    MapErrDropCount,
    MapErrInject,
    MapIrqStatus,
    MapIrqEnable,
    MapRandAlarm,
    MapXcoreAlarm,
    MapCount
  } map_e;

  typedef struct {
    string name;
    int unsigned offset;
    int unsigned package_offset;
    int unsigned count;
    logic [31:0] reset;
    bit read_only;
    bit built;
  } register_t;

  register_t map[MapCount];

  function automatic void define(map_e index, string name, int unsigned offset,
                                 int unsigned package_offset, int unsigned count,
                                 logic [31:0] reset, bit read_only, bit built);
    map[index].name = name;
    map[index].offset = offset;
    map[index].package_offset = package_offset;
    map[index].count = count;
    map[index].reset = reset;
    map[index].read_only = read_only;
    map[index].built = built;
  endfunction

  // Registers of features not built yet read as zero and ignore writes
  initial begin
    define(MapId, "RegId", 'h0000, smn_reg_pkg::RegId, 1, SpecId, 1, 1);
    define(MapStatus, "RegStatus", 'h0004, smn_reg_pkg::RegStatus, 1, 0, 1, 1);
    define(MapSliceMode, "RegSliceMode", 'h0100, smn_reg_pkg::RegSliceMode, NUM_SLICES, 0, 0, 1);
    define(MapLfsrSeed, "RegLfsrSeed", 'h0140, smn_reg_pkg::RegLfsrSeed, NUM_SLICES,
           32'(SpecSeedReset), 0, 1);
    define(MapWayMask, "RegWayMask", 'h0200, smn_reg_pkg::RegWayMask, NumClasses,
           32'(SpecWayMaskReset), 0, 1);
    define(MapQuota, "RegQuota", 'h0240, smn_reg_pkg::RegQuota, NumClasses, 32'(SpecQuotaReset), 0,
           1);
    define(MapRandThresh, "RegRandThresh", 'h0280, smn_reg_pkg::RegRandThresh, NumClasses, 0, 0, 1);
    define(MapXcoreThresh, "RegXcoreThresh", 'h02C0, smn_reg_pkg::RegXcoreThresh, NumClasses, 0, 0,
           1);
    define(MapRandCount, "RegRandCount", 'h0300, smn_reg_pkg::RegRandCount, NumClasses, 0, 0, 1);
    define(MapXcoreCount, "RegXcoreCount", 'h0340, smn_reg_pkg::RegXcoreCount, NumClasses, 0, 0, 1);
    define(MapSwapSelect, "RegSwapSelect", 'h0380, smn_reg_pkg::RegSwapSelect, 1, 0, 0, 1);
    define(MapSwapData, "RegSwapData", 'h0384, smn_reg_pkg::RegSwapData, 1, 0, 0, 1);
    define(MapWindowLength, "RegWindowLength", 'h0390, smn_reg_pkg::RegWindowLength, 1,
           SpecWindowLengthReset, 0, 1);
    define(MapWindowSeq, "RegWindowSeq", 'h0394, smn_reg_pkg::RegWindowSeq, 1, 0, 1, 1);
    define(MapIoIrqCore, "RegIoIrqCore", 'h0398, smn_reg_pkg::RegIoIrqCore, 1, 0, 0, 1);
    define(MapCausedCount, "RegCausedCount", 'h0400, smn_reg_pkg::RegCausedCount, NumAgents, 0, 0,
           1);
    define(MapReceivedCount, "RegReceivedCount", 'h0480, smn_reg_pkg::RegReceivedCount, NumAgents,
           0, 0, 1);
    define(MapTrackerLimit, "RegTrackerLimit", 'h0500, smn_reg_pkg::RegTrackerLimit, 1,
           32'(SpecLimitReset), 0, 1);
    define(MapTimeout, "RegTimeout", 'h0504, smn_reg_pkg::RegTimeout, 1, 32'(SpecTimeoutReset), 0,
           1);
    define(MapScrubCtrl, "RegScrubCtrl", 'h0508, smn_reg_pkg::RegScrubCtrl, 1, SpecScrubReset, 0,
           1);
    define(MapFlushCtrl, "RegFlushCtrl", 'h0520, smn_reg_pkg::RegFlushCtrl, 1, 0, 0, 1);
    define(MapFlushWay, "RegFlushWay", 'h0524, smn_reg_pkg::RegFlushWay, 1, 0, 0, 1);
    define(MapFlushStartLo, "RegFlushStartLo", 'h0528, smn_reg_pkg::RegFlushStartLo, 1, 0, 0, 1);
    define(MapFlushStartHi, "RegFlushStartHi", 'h052C, smn_reg_pkg::RegFlushStartHi, 1, 0, 0, 1);
    define(MapFlushEndLo, "RegFlushEndLo", 'h0530, smn_reg_pkg::RegFlushEndLo, 1, 0, 0, 1);
    define(MapFlushEndHi, "RegFlushEndHi", 'h0534, smn_reg_pkg::RegFlushEndHi, 1, 0, 0, 1);
    define(MapFlushStatus, "RegFlushStatus", 'h0538, smn_reg_pkg::RegFlushStatus, 1, 0, 0, 1);
    define(MapErrStatus, "RegErrStatus", 'h0600, smn_reg_pkg::RegErrStatus, 1, 0, 0, 1);
    define(MapErrInfo, "RegErrInfo", 'h0604, smn_reg_pkg::RegErrInfo, 1, 0, 1, 1);
    define(MapErrAddrLo, "RegErrAddrLo", 'h0608, smn_reg_pkg::RegErrAddrLo, 1, 0, 1, 1);
    define(MapErrAddrHi, "RegErrAddrHi", 'h060C, smn_reg_pkg::RegErrAddrHi, 1, 0, 1, 1);
    define(MapTagCorrCount, "RegTagCorrCount", 'h0610, smn_reg_pkg::RegTagCorrCount, 1, 0, 0, 1);
    define(MapDataCorrCount, "RegDataCorrCount", 'h0614, smn_reg_pkg::RegDataCorrCount, 1, 0, 0, 1);
    define(MapErrDropCount, "RegErrDropCount", 'h0618, smn_reg_pkg::RegErrDropCount, 1, 0, 0, 1);
    define(MapErrInject, "RegErrInject", 'h0620, smn_reg_pkg::RegErrInject, 1, 0, 0, 1);
    define(MapIrqStatus, "RegIrqStatus", 'h0700, smn_reg_pkg::RegIrqStatus, 1, 0, 0, 1);
    define(MapIrqEnable, "RegIrqEnable", 'h0704, smn_reg_pkg::RegIrqEnable, 1, 0, 0, 1);
    define(MapRandAlarm, "RegRandAlarm", 'h0708, smn_reg_pkg::RegRandAlarm, 1, 0, 0, 1);
    define(MapXcoreAlarm, "RegXcoreAlarm", 'h070C, smn_reg_pkg::RegXcoreAlarm, 1, 0, 0, 1);
  end

  // Address to register and element, or not mapped
  function automatic bit decode(logic [15:0] address, output map_e index,
                                output int unsigned element);
    index   = MapId;
    element = 0;
    if (address[1:0] != 2'b00) return 0;
    for (int unsigned r = 0; r < MapCount; r++) begin
      if (address >= map[r].offset && address < map[r].offset + 4 * map[r].count) begin
        index   = map_e'(r);
        element = (address - map[r].offset) / 4;
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic logic [15:0] address_of(map_e index, int unsigned element = 0);
    return 16'(map[index].offset + 4 * element);
  endfunction

  // Invalid values and read-only registers
  function automatic bit refuses_write(map_e index, logic [31:0] data);
    if (map[index].read_only) return 1;
    case (index)
      MapLfsrSeed, MapWayMask, MapTimeout: return data[15:0] == '0;
      MapQuota: return data[4:0] > 5'd16;
      MapTrackerLimit: return data[5:0] == '0 || 32'(data[5:0]) > TRACKERS - 2;
      MapErrInject: begin
        if (32'(data[3:0]) >= NUM_SLICES || data[6:4] > 3'd4) return 1;
        if ((data[6:4] == 3'd1 || data[6:4] == 3'd2) && 32'(data[14:8]) >= SpecTagCodeW) return 1;
        if ((data[6:4] == 3'd3 || data[6:4] == 3'd4) && 32'(data[14:8]) >= SpecDataCodeW) return 1;
        return 0;
      end
      MapFlushCtrl: begin
        return data[2:1] == 2'd3 || (data[0] && flush_seen[period%2].busy)
            || (data[0] && data[2:1] != 2'd0 && flush.end_line < flush.start_line);
      end
      MapFlushWay: return 32'(data[3:0]) >= NUM_SLICES || 32'(data[26:16]) >= SETS;
      default: return 0;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic [NUM_SLICES-1:0] secure;
    logic [NUM_SLICES-1:0] masks;
    logic [NUM_SLICES-1:0][15:0] seed;
    logic [NUM_SLICES-1:0] load;
    logic [NumClasses-1:0][15:0] way_mask;
    logic [NumClasses-1:0][4:0] quota;
    logic [5:0] limit;
    logic [15:0] timeout;
    logic scrub_enable;
    logic [15:0] scrub_interval;
  } config_t;

  typedef struct packed {
    logic valid;
    logic overflow;
    logic [3:0] kind;
    logic [3:0] slice;
    logic [10:0] set;
    logic [3:0] way;
    logic beat;
    logic [4:0] agent;
    logic [3:0] opcode;
    logic [39:0] line;
  } error_log_t;

  function automatic config_t reset_config();
    config_t value;
    value = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) value.seed[s] = SpecSeedReset;
    for (int unsigned c = 0; c < NumClasses; c++) begin
      value.way_mask[c] = SpecWayMaskReset;
      value.quota[c] = SpecQuotaReset;
    end
    value.limit = SpecLimitReset;
    value.timeout = SpecTimeoutReset;
    value.scrub_enable = SpecScrubReset[0];
    value.scrub_interval = SpecScrubReset[31:16];
    return value;
  endfunction

  // Counts, window and core interrupts. Counter 0 is the random-tier count
  // and counter 1 the cross-core count.
  typedef struct packed {
    logic [1:0][NumClasses-1:0][31:0] thresh;
    logic [1:0][NumClasses-1:0][31:0] count;
    logic [4:0] swap_select;
    logic [31:0] swap_data;
    logic [31:0] window_length;
    logic [31:0] remaining;
    logic window_last;
    logic [31:0] window_seq;
    logic [3:0] io_core;
    logic [NumAgents-1:0][31:0] caused;
    logic [NumAgents-1:0][31:0] received;
    logic [NumCores-1:0] irq_status;
    logic [1:0][NumClasses-1:0] alarm;
  } counts_t;

  // A register write of the current access phase, applied by the count update
  typedef struct packed {
    logic valid;
    map_e index;
    logic [4:0] element;
    logic [31:0] data;
  } count_write_t;

  config_t state;
  config_t config_history[History];
  error_log_t error_log;
  logic [31:0] tag_count, data_count, drop_count;
  logic [31:0] inject_value;
  logic irq_enable;
  logic [NumCores-1:0] irq_enable_core;

  // Flush engine and the slices' side of the maintenance ports
  typedef struct packed {
    logic [1:0] kind;
    logic [3:0] way_slice;
    logic [3:0] way;
    logic [10:0] set;
    logic [39:0] start_line;
    logic [39:0] end_line;
    logic busy;
    logic done;
    logic error;
  } flush_t;

  flush_t flush;
  flush_t flush_seen[2];
  // Steps still to be taken: one way, or the lines from next_line to last_line
  bit step_pending;
  bit step_is_way;
  logic [3:0] way_slice_at_start;
  logic [3:0] way_at_start;
  logic [10:0] way_set_at_start;
  maint_kind_e step_kind;
  logic [39:0] next_line, last_line;
  int unsigned outstanding_steps;
  int unsigned flush_start_period;
  int unsigned last_taken_period;
  bit first_taken;
  // BUSY and DONE have no stated latency after the last step completes
  int unsigned finish_period = 0;
  localparam int unsigned FinishSlack = 3;
  int unsigned steps_taken = 0;
  int unsigned pending_done[NUM_SLICES][$];
  // The monitor registers the done reports on entry, so the model takes them a period late
  maint_done_t [NUM_SLICES-1:0] done_entered = '0;
  int unsigned maint_ready_percent = 100;
  int unsigned done_error_percent = 0;
  int unsigned done_delay_max = 12;

  counts_t counts;
  // Model state after the update of each of the last two periods
  counts_t counts_seen[2];
  count_write_t count_write;
  victim_event_t [NUM_SLICES-1:0] event_history[History];
  logic [1:0][NumClasses-1:0] crossing_pending;
  agent_id_t [1:0][NumClasses-1:0] crossing_agent;
  // Crossings seen by the model, for tests that need to know one happened
  int unsigned crossings_seen = 0;

  // Reads of the log, the counts and the status are skipped until then
  int unsigned settle_until = 0;
  // Set while a test decides the log's outcome by itself
  bit log_unknown = 0;

  // Expected injection pulses
  typedef struct {
    logic [2:0]  kind;
    logic [6:0]  bit_index;
    logic [1:0]  word;
    logic        beat;
    int unsigned deadline;
  } pulse_t;
  pulse_t pending_inject[NUM_SLICES][$];

  int unsigned load_pulses[NUM_SLICES];
  int unsigned inject_pulses[NUM_SLICES];
  way_t way_seen[NUM_SLICES][History];

  function automatic void reset_reference();
    state = reset_config();
    for (int unsigned k = 0; k < History; k++) config_history[k] = state;
    error_log = '0;
    tag_count = '0;
    data_count = '0;
    drop_count = '0;
    inject_value = '0;
    irq_enable = 1'b0;
    irq_enable_core = '0;
    counts = '0;
    counts.window_length = SpecWindowLengthReset;
    counts.remaining = SpecWindowLengthReset;
    counts.window_last = (SpecWindowLengthReset == 0);
    counts_seen[0] = counts;
    counts_seen[1] = counts;
    count_write = '0;
    crossing_pending = '0;
    crossing_agent = '0;
    for (int unsigned k = 0; k < History; k++) event_history[k] = '0;
    flush = '0;
    flush_seen[0] = flush;
    flush_seen[1] = flush;
    step_pending = 0;
    outstanding_steps = 0;
    done_entered = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) pending_done[s].delete();
    for (int unsigned s = 0; s < NUM_SLICES; s++) pending_inject[s].delete();
  endfunction

  function automatic bit volatile_register(map_e index);
    return index inside {MapStatus, MapErrStatus, MapErrInfo, MapErrAddrLo, MapErrAddrHi,
        MapTagCorrCount, MapDataCorrCount, MapErrDropCount};
  endfunction

  function automatic bit log_register(map_e index);
    return index inside {MapErrStatus, MapErrInfo, MapErrAddrLo, MapErrAddrHi};
  endfunction

  function automatic bit count_register(map_e index);
    return index inside {MapRandThresh, MapXcoreThresh, MapRandCount, MapXcoreCount,
        MapSwapSelect, MapSwapData, MapWindowLength, MapWindowSeq, MapIoIrqCore, MapCausedCount,
        MapReceivedCount, MapIrqStatus, MapRandAlarm, MapXcoreAlarm};
  endfunction

  function automatic logic [31:0] count_read(counts_t seen, map_e index, int unsigned element);
    case (index)
      MapRandThresh: return seen.thresh[0][element];
      MapXcoreThresh: return seen.thresh[1][element];
      MapRandCount: return seen.count[0][element];
      MapXcoreCount: return seen.count[1][element];
      MapSwapSelect: return 32'(seen.swap_select);
      MapSwapData: return seen.swap_data;
      MapWindowLength: return seen.window_length;
      MapWindowSeq: return seen.window_seq;
      MapIoIrqCore: return 32'(seen.io_core);
      MapCausedCount: return seen.caused[element];
      MapReceivedCount: return seen.received[element];
      MapIrqStatus: return 32'(seen.irq_status);
      MapRandAlarm: return 32'(seen.alarm[0]);
      MapXcoreAlarm: return 32'(seen.alarm[1]);
      default: return '0;
    endcase
  endfunction

  // Slice index of a line, by the address mapping's hash
  function automatic int unsigned line_slice(logic [39:0] line);
    logic [3:0] hash;
    hash = '0;
    for (int unsigned group = 0; group < 10; group++) hash ^= line[group*4+:4];
    case (NUM_SLICES)
      16: return hash;
      4: return hash[3:2] ^ hash[1:0];
      2: return ^hash;
      default: return 0;
    endcase
  endfunction

  // Steps taken and completed in this period, checked against the walk
  function automatic void flush_cycle(int unsigned now);
    int unsigned expected_slice, valid_count;
    bit gap_allowed;

    valid_count = $countones(maint_valid);
    if (valid_count > 1)
      fail($sformatf("maint_valid_o 0x%0h: several slices at once", maint_valid));

    expected_slice = 0;
    if (step_pending) expected_slice = step_is_way ? way_slice_at_start : line_slice(next_line);
    gap_allowed = !step_pending || now <= flush_start_period + 1;

    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (maint_valid[s] === 1'b1) begin
        if (!step_pending) begin
          fail($sformatf("slice %0d: maintenance step with none expected", s));
        end else if (s != expected_slice) begin
          fail($sformatf("maintenance step to slice %0d, expected slice %0d", s, expected_slice));
        end else if (step_is_way && (maint[s].kind !== MaintFlushWay
                     || maint[s].set !== way_set_at_start || maint[s].way !== way_at_start)) begin
          fail($sformatf(
               "flush way step %p, expected set %0d way %0d",
               maint[s],
               way_set_at_start,
               way_at_start
               ));
        end else if (!step_is_way && (maint[s].kind !== step_kind
                     || maint[s].line_addr !== next_line)) begin
          fail($sformatf(
               "range step %p, expected kind %0d line 0x%0h", maint[s], step_kind, next_line));
        end else if (maint_ready[s]) begin
          steps_taken++;
          outstanding_steps++;
          first_taken = 1;
          last_taken_period = now;
          pending_done[s].push_back(now + $urandom_range(done_delay_max, 1));
          if (step_is_way || next_line == last_line) step_pending = 0;
          else next_line++;
        end
      end
    end
    if (step_pending && valid_count == 0 && !gap_allowed) begin
      fail($sformatf(
           "no maintenance step in period %0d with one due for slice %0d", now, expected_slice));
    end

    // Completions
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (done_entered[s].valid) begin
        if (outstanding_steps == 0) fail("completion with no step outstanding");
        else outstanding_steps--;
        if (done_entered[s].err) flush.error = 1'b1;
      end
    end
    done_entered = maint_done;
    if (flush.busy && !step_pending && outstanding_steps == 0) begin
      flush.busy = 1'b0;
      flush.done = 1'b1;
      finish_period = now;
    end
  endfunction

  // One update of the counts with the events that reached the monitor
  // CountLag periods ago and the write of this access phase
  function automatic void count_update(victim_event_t [NUM_SLICES-1:0] events);
    logic [NumCores-1:0] irq_set;
    logic [1:0][NumClasses-1:0] alarm_set;
    logic close;
    logic [31:0] new_length;
    count_write_t w;

    w = count_write;
    count_write = '0;

    // Crossings of the previous update
    irq_set = '0;
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        if (crossing_pending[t][c]) begin
          if (crossing_agent[t][c] == IoAgent) irq_set[counts.io_core] = 1'b1;
          else irq_set[crossing_agent[t][c][3:0]] = 1'b1;
        end
      end
    end
    alarm_set = crossing_pending;
    crossing_pending = '0;

    close = counts.window_last || (w.valid && w.index == MapWindowLength);

    // Class counts
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned c = 0; c < NumClasses; c++) begin
        logic [31:0] old, limit, sum;
        int unsigned increment;
        bit plain, swapped, crossed;
        old = counts.count[t][c];
        limit = counts.thresh[t][c];
        sum = old;
        crossed = 0;
        increment = 0;
        plain = w.valid && w.index == (t == 0 ? MapRandCount : MapXcoreCount) && w.element == c;
        swapped = w.valid && w.index == MapSwapData && counts.swap_select == 5'(t * 16 + c);
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          if (events[s].valid && events[s].cls == c
              && (t == 0 ? events[s].tier == TierRandom : events[s].cross_core)) begin
            increment++;
            sum = saturating_add(sum, 1);
            if (!crossed && !plain && old < limit && sum >= limit) begin
              crossed = 1;
              crossing_pending[t][c] = 1'b1;
              crossing_agent[t][c] = events[s].agent;
              crossings_seen++;
            end
          end
        end
        if (plain) begin
          counts.count[t][c] = w.data;
        end else if (swapped) begin
          counts.swap_data   = sum;
          counts.count[t][c] = w.data;
        end else if (close) begin
          counts.count[t][c] = '0;
        end else begin
          counts.count[t][c] = sum;
        end
      end
    end

    // Per-agent counts
    for (int unsigned a = 0; a < NumAgents; a++) begin
      int unsigned caused, received;
      caused   = 0;
      received = 0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (events[s].valid && events[s].cross_core && events[s].agent == a) caused++;
        if (a < NumCores && events[s].valid && events[s].victim_core_valid[a]
            && events[s].agent != a) begin
          received++;
        end
      end
      if (w.valid && w.index == MapCausedCount && w.element == a) counts.caused[a] = w.data;
      else counts.caused[a] = counts.caused[a] + caused;
      if (w.valid && w.index == MapReceivedCount && w.element == a) counts.received[a] = w.data;
      else counts.received[a] = counts.received[a] + received;
    end

    // Window
    new_length = (w.valid && w.index == MapWindowLength) ? w.data : counts.window_length;
    if (close) begin
      counts.window_seq++;
      counts.window_length = new_length;
      counts.remaining = new_length;
      counts.window_last = (new_length == 0);
    end else begin
      counts.window_last = (counts.remaining == 1);
      counts.remaining--;
    end

    // Other registers, and clears that lose to a set of the same period
    if (w.valid) begin
      case (w.index)
        MapRandThresh: counts.thresh[0][w.element] = w.data;
        MapXcoreThresh: counts.thresh[1][w.element] = w.data;
        MapSwapSelect: counts.swap_select = w.data[4:0];
        MapIoIrqCore: counts.io_core = w.data[3:0];
        MapIrqStatus: counts.irq_status &= ~w.data[15:0];
        MapRandAlarm: counts.alarm[0] &= ~w.data[15:0];
        MapXcoreAlarm: counts.alarm[1] &= ~w.data[15:0];
        default: ;
      endcase
    end
    counts.irq_status |= irq_set;
    counts.alarm |= alarm_set;
  endfunction

  function automatic logic [31:0] info_word(error_log_t entry);
    return 32'(entry.slice) | (32'(entry.way) << 4) | (32'(entry.beat) << 8) |
        (32'(entry.agent) << 9) | (32'(entry.opcode) << 14) | (32'(entry.set) << 18);
  endfunction

  function automatic logic [31:0] status_word(error_log_t entry);
    return 32'(entry.valid) | (32'(entry.kind) << 4) | (32'(entry.overflow) << 8);
  endfunction

  // Expected read value and the bits compared
  function automatic logic [31:0] expected_read(map_e index, int unsigned element,
                                                output logic [31:0] compare);
    compare = '1;
    case (index)
      MapId: return SpecId;
      MapStatus: return 32'(&init_done);
      MapSliceMode: return {30'b0, state.masks[element], state.secure[element]};
      MapLfsrSeed: return 32'(state.seed[element]);
      MapWayMask: return 32'(state.way_mask[element]);
      MapQuota: return 32'(state.quota[element]);
      MapTrackerLimit: return 32'(state.limit);
      MapTimeout: return 32'(state.timeout);
      MapScrubCtrl: return {state.scrub_interval, 15'b0, state.scrub_enable};
      MapErrStatus: begin
        // KIND is only defined while VALID is set
        if (!error_log.valid) compare[7:4] = '0;
        return status_word(error_log);
      end
      MapErrInfo: return info_word(error_log);
      MapErrAddrLo: return error_log.line[31:0];
      MapErrAddrHi: return 32'(error_log.line[39:32]);
      MapTagCorrCount: return tag_count;
      MapDataCorrCount: return data_count;
      MapErrInject: return inject_value;
      MapErrDropCount: return drop_count;
      MapFlushCtrl: return 32'(flush.kind) << 1;
      MapFlushWay: return 32'(flush.way_slice) | (32'(flush.way) << 4) | (32'(flush.set) << 16);
      MapFlushStartLo: return 32'(flush.start_line[25:0]) << 6;
      MapFlushStartHi: return 32'(flush.start_line[39:26]);
      MapFlushEndLo: return 32'(flush.end_line[25:0]) << 6;
      MapFlushEndHi: return 32'(flush.end_line[39:26]);
      MapFlushStatus: begin
        flush_t seen;
        seen = flush_seen[period%2];
        if (period < finish_period + FinishSlack) compare[1:0] = '0;
        return 32'(seen.busy) | (32'(seen.done) << 1) | (32'(seen.error) << 2);
      end
      MapIrqEnable: return (32'(irq_enable) << 16) | 32'(irq_enable_core);
      default: return '0;
    endcase
  endfunction

  function automatic void apply_write(map_e index, int unsigned element, logic [31:0] data,
                                      int unsigned access_period);
    case (index)
      MapSliceMode: begin
        state.secure[element] = data[0];
        state.masks[element]  = data[1];
      end
      MapLfsrSeed: begin
        state.seed[element] = data[15:0];
        state.load[element] = 1'b1;
      end
      MapWayMask: state.way_mask[element] = data[15:0];
      MapQuota: state.quota[element] = data[4:0];
      MapTrackerLimit: state.limit = data[5:0];
      MapTimeout: state.timeout = data[15:0];
      MapScrubCtrl: begin
        state.scrub_enable   = data[0];
        state.scrub_interval = data[31:16];
      end
      MapErrStatus: begin
        if (data[0]) begin
          error_log.valid = 1'b0;
          error_log.overflow = 1'b0;
        end
      end
      MapTagCorrCount: tag_count = data;
      MapDataCorrCount: data_count = data;
      MapErrInject: begin
        pulse_t pulse;
        inject_value = data & SpecInjectFields;
        pulse.kind = data[6:4];
        pulse.bit_index = data[14:8];
        pulse.word = data[17:16];
        pulse.beat = data[18];
        pulse.deadline = access_period + SpecConfigDelay;
        if (data[6:4] != 3'd0) pending_inject[data[3:0]].push_back(pulse);
      end
      MapIrqEnable: begin
        irq_enable = data[16];
        irq_enable_core = data[15:0];
      end
      MapErrDropCount: drop_count = data;
      MapFlushCtrl: begin
        flush.kind = data[2:1];
        if (data[0]) begin
          flush.busy = 1'b1;
          flush.done = 1'b0;
          flush.error = 1'b0;
          step_pending = 1;
          step_is_way = (data[2:1] == 2'd0);
          way_slice_at_start = flush.way_slice;
          way_at_start = flush.way;
          way_set_at_start = flush.set;
          step_kind = maint_kind_e'(data[2:1]);
          next_line = flush.start_line;
          last_line = flush.end_line;
          flush_start_period = access_period;
          first_taken = 0;
        end
      end
      MapFlushWay: begin
        flush.way_slice = data[3:0];
        flush.way = data[7:4];
        flush.set = data[26:16];
      end
      MapFlushStartLo: flush.start_line[25:0] = data[31:6];
      MapFlushStartHi: flush.start_line[39:26] = data[13:0];
      MapFlushEndLo: flush.end_line[25:0] = data[31:6];
      MapFlushEndHi: flush.end_line[39:26] = data[13:0];
      MapFlushStatus: begin
        if (data[1]) flush.done = 1'b0;
        if (data[2]) flush.error = 1'b0;
      end
      default: begin
        if (count_register(index)) begin
          count_write.valid = 1'b1;
          count_write.index = index;
          count_write.element = 5'(element);
          count_write.data = data;
        end
      end
    endcase
  endfunction

  function automatic logic [31:0] saturating_add(logic [31:0] count, int unsigned increment);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(increment);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  function automatic bit loggable(logic [3:0] kind);
    return kind inside {4'd2, 4'd4, 4'd5, 4'd6, 4'd7, 4'd8};
  endfunction

  // A dropped beat is a protocol error with OPCODE 0 and line address 0
  function automatic error_log_t route_capture(route_error_t drop);
    error_log_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.kind = 4'd7;
    entry.slice = drop.slice;
    entry.agent = drop.agent;
    return entry;
  endfunction

  // The fields each kind keeps
  function automatic error_log_t capture(error_event_t event_in, int unsigned slice);
    error_log_t entry;
    entry = '0;
    entry.valid = 1'b1;
    entry.kind = event_in.kind;
    entry.slice = 4'(slice);
    case (event_in.kind)
      EvTagUncorr: begin
        entry.set = event_in.set;
        entry.way = event_in.way;
      end
      EvDataUncorr: begin
        entry.set  = event_in.set;
        entry.way  = event_in.way;
        entry.beat = event_in.beat;
      end
      EvAxiRead, EvAxiWrite: entry.line = event_in.line_addr;
      default: begin
        entry.agent  = event_in.agent;
        entry.opcode = event_in.opcode;
        entry.line   = event_in.line_addr;
      end
    endcase
    return entry;
  endfunction

  // Reference victim choice for a set whose ways are all valid
  function automatic int unsigned drrip_pick(logic [15:0] members, probe_t probe);
    int unsigned best;
    best = Ways;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (members[w] && (best == Ways || probe.rrpv[w] > probe.rrpv[best])) best = w;
    end
    return best;
  endfunction

  function automatic int unsigned reference_victim(config_t setting, int unsigned slice,
                                                   probe_t probe);
    logic [15:0] allowed, shielded, own;
    int unsigned held[NumClasses];
    logic [NumCores-1:0] requester_bit;
    logic [3:0] start;

    allowed = setting.masks[slice] ? setting.way_mask[probe.requester_cls] : 16'hFFFF;
    if (!setting.secure[slice]) return drrip_pick(allowed, probe);

    for (int unsigned c = 0; c < NumClasses; c++) held[c] = 0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (probe.core_valid[w] != '0) held[probe.cls[w]]++;
    end
    requester_bit = (probe.agent < NumCores) ? core_vec_t'(1) << probe.agent : '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      shielded[w] = (probe.core_valid[w] != '0)
          && held[probe.cls[w]] <= int'(setting.quota[probe.cls[w]]);
      own[w] = (probe.agent < NumCores) && (probe.core_valid[w] == requester_bit);
    end

    if ((allowed & ~shielded) != '0) return drrip_pick(allowed & ~shielded, probe);
    if ((allowed & shielded & own) != '0) return drrip_pick(allowed & shielded & own, probe);

    start = setting.seed[slice][3:0];
    for (int unsigned k = 0; k < Ways; k++) begin
      if (allowed[(start+k)%Ways]) return (start + k) % Ways;
    end
    return Ways;
  endfunction

  function automatic config_t config_at(int unsigned at_period);
    return config_history[at_period%History];
  endfunction

  // ---------------------------------------------------------------------
  // Checks every cycle
  // ---------------------------------------------------------------------

  int unsigned last_reset_period = 0;
  int unsigned access_period;
  logic [31:0] access_rdata;
  logic access_error;

  always @(posedge clk) begin : every_cycle
    int unsigned now;
    map_e index;
    int unsigned element;
    bit mapped;
    bit refuse;
    logic [31:0] expected;
    logic [31:0] compare;
    config_t lagged;
    int unsigned tag_increment;
    int unsigned data_increment;
    int unsigned drop_increment;
    int unsigned logged;
    int unsigned first_logged;

    now = period;

    // Always
    if (pready !== 1'b1) fail("pready_o is not high");
    if (rst_n && irq_core !== (counts.irq_status & irq_enable_core)) begin
      fail($sformatf(
           "irq_core_o 0x%04h, expected 0x%04h", irq_core, counts.irq_status & irq_enable_core));
    end
    if (!rst_n && irq_core !== '0) fail("irq_core_o raised in reset");
    if (!rst_n && maint_valid !== '0) fail("maintenance step in reset");
    if (pslverr !== 1'b0 && !(psel && penable && rst_n)) fail("pslverr_o outside an access phase");

    if (!rst_n) begin
      last_reset_period = now;
      if (pslverr !== 1'b0) fail("pslverr_o high in reset");
      if (irq_error !== 1'b0) fail("irq_error_o high in reset");
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (inject[s].arm !== 1'b0) fail($sformatf("inject_o[%0d].arm high in reset", s));
      end
      reset_reference();
    end

    // Configuration toward the slices
    lagged = config_at(now + History - CfgLag);
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      slice_cfg_t want;
      want.mode = lagged.secure[s] ? ModeSecure : ModeDrrip;
      want.masks_on = lagged.masks[s];
      want.way_mask = lagged.way_mask;
      want.quota = lagged.quota;
      want.lfsr_seed = lagged.seed[s];
      want.lfsr_load = lagged.load[s] && rst_n;
      want.agent_tracker_limit = lagged.limit;
      want.timeout = lagged.timeout;
      want.scrub_enable = lagged.scrub_enable;
      want.scrub_interval = lagged.scrub_interval;
      if (cfg[s] !== want) begin
        fail($sformatf("cfg_o[%0d] = %p, expected %p", s, cfg[s], want));
      end
      if (cfg[s].lfsr_load === 1'b1) load_pulses[s]++;
    end

    // Victim choice of the pass that was in T3 last period
    if (rst_n && now >= last_reset_period + 3) begin
      config_t seen;
      seen = config_at(now + History - 1 - SpecConfigDelay);
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        int unsigned want_way;
        want_way = reference_victim(seen, s, probe_history[(now+History-1)%History][s]);
        way_seen[s][(now+History-1)%History] = victim_way[s];
        if (victim_found[s] !== 1'b1 || victim_park[s] !== 1'b0
            || 32'(victim_way[s]) != want_way) begin
          fail($sformatf(
               "slice %0d victim way %0d (found %b park %b), expected way %0d",
               s,
               victim_way[s],
               victim_found[s],
               victim_park[s],
               want_way
               ));
        end
      end
    end
    probe_history[now%History] = probe_now;

    if (rst_n) begin
      // Injection pulses
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (inject[s].arm === 1'b1) begin
          inject_pulses[s]++;
          if (pending_inject[s].size() == 0) begin
            fail($sformatf("inject_o[%0d] armed with no injection written", s));
          end else begin
            if (inject[s].kind !== inject_kind_e'(pending_inject[s][0].kind)) begin
              fail($sformatf(
                   "inject_o[%0d].kind %0d, expected %0d",
                   s,
                   inject[s].kind,
                   pending_inject[s][0].kind
                   ));
            end
            if (inject[s].bit_index !== pending_inject[s][0].bit_index
                || inject[s].word !== pending_inject[s][0].word
                || inject[s].beat !== pending_inject[s][0].beat) begin
              fail($sformatf(
                   "inject_o[%0d] bit %0d word %0d beat %0d, expected %0d, %0d, %0d",
                   s,
                   inject[s].bit_index,
                   inject[s].word,
                   inject[s].beat,
                   pending_inject[s][0].bit_index,
                   pending_inject[s][0].word,
                   pending_inject[s][0].beat
                   ));
            end
            void'(pending_inject[s].pop_front());
          end
        end
        if (pending_inject[s].size() != 0 && pending_inject[s][0].deadline < now) begin
          fail($sformatf("inject_o[%0d] not armed by period %0d", s, pending_inject[s][0].deadline
               ));
          void'(pending_inject[s].pop_front());
        end
      end

      // Error interrupt
      if (now >= settle_until && !log_unknown && irq_error !== (error_log.valid && irq_enable)) begin
        fail($sformatf("irq_error_o %b, expected %b", irq_error, error_log.valid && irq_enable));
      end

      // APB access phase
      state.load = '0;
      if (psel && penable) begin
        mapped = decode(paddr, index, element);
        refuse = !mapped || (pwrite && refuses_write(index, pwdata));
        // A start just after the last step completed may find BUSY either way
        if (mapped && pwrite && index == MapFlushCtrl && pwdata[0] && pwdata[2:1] != 2'd3
            && now < finish_period + FinishSlack && pslverr === 1'b1 && !refuse) begin
          refuse = 1;
        end
        access_period = now;
        access_rdata  = prdata;
        access_error  = pslverr;
        if (pslverr !== refuse) begin
          fail($sformatf(
               "%s 0x%04h (data 0x%08h): pslverr %b, expected %b",
               pwrite ? "write" : "read",
               paddr,
               pwdata,
               pslverr,
               refuse
               ));
        end
        if (!pwrite && refuse && prdata !== '0) begin
          fail($sformatf("refused read 0x%04h returned 0x%08h", paddr, prdata));
        end
        if (!pwrite && !refuse && count_register(index)) begin
          // Counts as they were after the update two periods ago, the error
          // bit of RegIrqStatus only once the log has settled
          expected = count_read(counts_seen[now%2], index, element);
          compare  = '1;
          if (index == MapIrqStatus) begin
            expected[16] = error_log.valid;
            if (now < settle_until || log_unknown) compare[16] = 1'b0;
          end
          if ((prdata & compare) !== (expected & compare)) begin
            fail(
                $sformatf(
                "read %s[%0d] = 0x%08h, expected 0x%08h", map[index].name, element, prdata, expected
                ));
          end
        end else if (!pwrite && !refuse && !(volatile_register(
                index
            ) && now < settle_until) && !(log_register(
                index
            ) && log_unknown)) begin
          expected = expected_read(index, element, compare);
          if ((prdata & compare) !== (expected & compare)) begin
            fail(
                $sformatf(
                "read %s[%0d] = 0x%08h, expected 0x%08h", map[index].name, element, prdata, expected
                ));
          end
        end
        if (pwrite && !refuse) apply_write(index, element, pwdata, now);
      end

      flush_cycle(now);

      // Slice error events
      tag_increment = 0;
      data_increment = 0;
      drop_increment = 0;
      logged = 0;
      first_logged = 0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (error_event[s].dropped != 0) begin
          settle_until = now + SettlePeriods;
          drop_increment += error_event[s].dropped;
        end
        if (error_event[s].valid) begin
          settle_until = now + SettlePeriods;
          if (error_event[s].kind == EvTagCorrected) tag_increment++;
          if (error_event[s].kind == EvDataCorrected) data_increment++;
          if (loggable(error_event[s].kind)) begin
            if (logged == 0) first_logged = s;
            logged++;
          end
        end
      end
      // Router drops rank after every slice
      if (route_error.valid) begin
        settle_until = now + SettlePeriods;
        if (logged == 0) first_logged = NUM_SLICES;
        logged += 1 + route_error.others;
      end
      tag_count  = saturating_add(tag_count, tag_increment);
      data_count = saturating_add(data_count, data_increment);
      if (logged != 0) begin
        if (!error_log.valid) begin
          if (first_logged == NUM_SLICES) begin
            error_log = route_capture(route_error);
          end else begin
            error_log = capture(error_event[first_logged], first_logged);
          end
          error_log.overflow = (logged > 1);
          drop_increment += logged - 1;
        end else begin
          error_log.overflow = 1'b1;
          drop_increment += logged;
        end
      end
      drop_count = saturating_add(drop_count, drop_increment);
    end

    // Victim events and the count update they reach
    if (rst_n) begin
      count_update(event_history[(now+History-CountLag)%History]);
      event_history[now%History] = victim_event;
    end else begin
      event_history[now%History] = '0;
    end
    counts_seen[now%2] = counts;
    flush_seen[now%2] = flush;

    config_history[now%History] = state;
    period <= now + 1;
  end

  // ---------------------------------------------------------------------
  // Stimulus. Every task starts and ends at a falling edge
  // ---------------------------------------------------------------------

  task automatic transfer(input bit write, input logic [15:0] address, input logic [31:0] data,
                          output logic [31:0] rdata, output logic error);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_expect(logic [15:0] address, logic [31:0] data, bit refused);
    logic [31:0] rdata;
    logic error;
    transfer(1'b1, address, data, rdata, error);
    if (error !== refused) begin
      fail($sformatf("write 0x%04h = 0x%08h: pslverr %b, expected %b", address, data, error, refused
           ));
    end
  endtask

  task automatic read_expect(logic [15:0] address, logic [31:0] value, bit refused = 0);
    logic [31:0] rdata;
    logic error;
    transfer(1'b0, address, 32'h0, rdata, error);
    if (error !== refused || rdata !== value) begin
      fail($sformatf(
           "read 0x%04h = 0x%08h (pslverr %b), expected 0x%08h (pslverr %b)",
           address,
           rdata,
           error,
           value,
           refused
           ));
    end
  endtask

  task automatic read_value(logic [15:0] address, output logic [31:0] value);
    logic error;
    transfer(1'b0, address, 32'h0, value, error);
    if (error !== 1'b0) fail($sformatf("read 0x%04h refused", address));
  endtask

  task automatic idle(int unsigned periods);
    repeat (periods) @(negedge clk);
  endtask

  task automatic settle();
    while (period < settle_until + 1) @(negedge clk);
  endtask

  task automatic pulse_errors(error_event_t [NUM_SLICES-1:0] events);
    error_event = events;
    @(negedge clk);
    error_event = '0;
  endtask

  task automatic pulse_with_drops(error_event_t [NUM_SLICES-1:0] events, route_error_t drops);
    error_event = events;
    route_error = drops;
    @(negedge clk);
    error_event = '0;
    route_error = '0;
  endtask

  // A drop for a missing slice: at 16 slices every field value names one, so
  // the router never reports there, but the monitor logs what it is given
  function automatic route_error_t random_drop(int unsigned others);
    route_error_t value;
    value.valid = 1'b1;
    value.agent = agent_id_t'($urandom_range(NumAgents - 1, 0));
    value.slice = slice_id_t'($urandom_range(
        MaxSlices - 1, (NUM_SLICES < MaxSlices) ? NUM_SLICES : 0
    ));
    value.others = RouteDropW'(others);
    return value;
  endfunction

  function automatic error_event_t random_error(error_kind_e kind);
    error_event_t value;
    value.valid = 1'b1;
    value.kind = kind;
    value.set = 11'($urandom_range(SETS - 1, 0));
    value.way = way_t'($urandom);
    value.beat = 1'($urandom);
    value.line_addr = {8'($urandom), 32'($urandom)};
    value.agent = agent_id_t'($urandom_range(NumAgents - 1, 0));
    value.opcode = opcode_e'($urandom_range(9, 0));
    value.dropped = '0;
    return value;
  endfunction

  task automatic apply_reset(int unsigned periods);
    psel = 1'b0;
    penable = 1'b0;
    init_done = '0;
    error_event = '0;
    route_error = '0;
    rst_n = 1'b0;
    idle(periods);
  endtask

  // Read every element of every register and compare with the reset column
  task automatic check_reset_values();
    for (int unsigned r = 0; r < MapCount; r++) begin
      for (int unsigned e = 0; e < map[r].count; e++) begin
        logic [31:0] value;
        value = map[r].built ? map[r].reset : 32'h0;
        // INIT_DONE follows the slices
        if (r == MapStatus) value = 32'(&init_done);
        read_expect(address_of(map_e'(r), e), value);
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic test_first_access();
    logic [31:0] rdata;
    logic error;

    begin_test("first_access_and_reset_values");
    apply_reset(5);

    // Release at a falling edge and start a transfer in the same cycle
    rst_n = 1'b1;
    transfer(1'b0, address_of(MapId), '0, rdata, error);
    if (access_period != last_reset_period + 2 || rdata !== SpecId || error !== 1'b0) begin
      fail($sformatf(
           "first read after reset: 0x%08h, pslverr %b, access in period %0d",
           rdata,
           error,
           access_period - last_reset_period
           ));
    end
    check_reset_values();

    // Register map against the package
    for (int unsigned r = 0; r < MapCount; r++) begin
      if (map[r].offset != map[r].package_offset) begin
        fail($sformatf(
             "%s at 0x%04h in the package, 0x%04h in the specification",
             map[r].name,
             map[r].package_offset,
             map[r].offset
             ));
      end
    end
    if (smn_reg_pkg::ConfigDelay != SpecConfigDelay) fail("package ConfigDelay differs");
    end_test();
  endtask

  task automatic test_init_status();
    begin_test("init_status");
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      init_done[NUM_SLICES-1-s] = 1'b1;
      settle_until = period + SettlePeriods;
      settle();
      read_expect(address_of(MapStatus), (s == NUM_SLICES - 1) ? 32'h1 : 32'h0);
    end
    end_test();
  endtask

  task automatic test_decode();
    logic [31:0] rdata;
    logic error;
    map_e index;
    int unsigned element;

    begin_test("address_decode");

    // Every word address read, and every unmapped one written
    for (int unsigned word = 0; word < 16384; word++) begin
      transfer(1'b0, 16'(word * 4), '0, rdata, error);
      if (error !== !decode(16'(word * 4), index, element)) begin
        fail($sformatf("read 0x%04h: pslverr %b", word * 4, error));
      end
    end
    for (int unsigned word = 0; word < 16384; word++) begin
      if (!decode(16'(word * 4), index, element)) write_expect(16'(word * 4), $urandom, 1);
    end

    // Misaligned, with data that would be accepted at the aligned address
    for (int unsigned r = 0; r < MapCount; r++) begin
      for (int unsigned low = 1; low < 4; low++) begin
        read_expect(address_of(map_e'(r)) + 16'(low), '0, 1);
        write_expect(address_of(map_e'(r)) + 16'(low), 32'h0000_0003, 1);
      end
    end

    // Per-slice registers of slices that are not built
    for (int unsigned s = NUM_SLICES; s < MaxSlices; s++) begin
      read_expect(16'(map[MapSliceMode].offset + 4 * s), '0, 1);
      read_expect(16'(map[MapLfsrSeed].offset + 4 * s), '0, 1);
      write_expect(16'(map[MapSliceMode].offset + 4 * s), 32'h3, 1);
      write_expect(16'(map[MapLfsrSeed].offset + 4 * s), 32'h1234, 1);
    end

    // Nothing above changed the state
    check_reset_values();
    end_test();
  endtask

  task automatic test_read_only();
    begin_test("read_only");
    foreach (map[r]) begin
      if (map[r].read_only) begin
        write_expect(address_of(map_e'(r)), 32'hFFFF_FFFF, 1);
        write_expect(address_of(map_e'(r)), 32'h0000_0001, 1);
      end
    end
    read_expect(address_of(MapId), SpecId);
    read_expect(address_of(MapWindowSeq), '0);
    read_expect(address_of(MapErrInfo), '0);
    end_test();
  endtask

  task automatic test_invalid_values();
    int unsigned last;
    begin_test("invalid_values");
    last = NUM_SLICES - 1;

    // Seed, zero is invalid, reserved bits ignored
    write_expect(address_of(MapLfsrSeed, last), 32'h0, 1);
    write_expect(address_of(MapLfsrSeed, last), 32'hFFFF_0000, 1);
    read_expect(address_of(MapLfsrSeed, last), 32'(SpecSeedReset));
    write_expect(address_of(MapLfsrSeed, last), 32'h0001_0001, 0);
    read_expect(address_of(MapLfsrSeed, last), 32'h1);
    write_expect(address_of(MapLfsrSeed, last), 32'hFFFF, 0);
    read_expect(address_of(MapLfsrSeed, last), 32'hFFFF);

    // Way mask, zero is invalid
    write_expect(address_of(MapWayMask, 15), 32'h0, 1);
    write_expect(address_of(MapWayMask, 15), 32'hFFFF_0000, 1);
    read_expect(address_of(MapWayMask, 15), 32'(SpecWayMaskReset));
    write_expect(address_of(MapWayMask, 15), 32'h8000, 0);
    read_expect(address_of(MapWayMask, 15), 32'h8000);

    // Quota, above 16 is invalid
    for (int unsigned value = 17; value < 32; value++) begin
      write_expect(address_of(MapQuota, 3), value, 1);
    end
    write_expect(address_of(MapQuota, 3), 32'h31, 1);
    read_expect(address_of(MapQuota, 3), 32'(SpecQuotaReset));
    write_expect(address_of(MapQuota, 3), 32'h20, 0);
    read_expect(address_of(MapQuota, 3), 32'h0);
    write_expect(address_of(MapQuota, 3), 32'd16, 0);
    read_expect(address_of(MapQuota, 3), 32'd16);

    // Tracker limit, 0 and above TRACKERS - 2 are invalid
    write_expect(address_of(MapTrackerLimit), 32'h0, 1);
    write_expect(address_of(MapTrackerLimit), 32'h40, 1);
    for (int unsigned value = TRACKERS - 1; value < 64; value++) begin
      write_expect(address_of(MapTrackerLimit), value, 1);
    end
    read_expect(address_of(MapTrackerLimit), 32'(SpecLimitReset));
    write_expect(address_of(MapTrackerLimit), TRACKERS - 2, 0);
    read_expect(address_of(MapTrackerLimit), TRACKERS - 2);
    write_expect(address_of(MapTrackerLimit), 32'h1, 0);
    read_expect(address_of(MapTrackerLimit), 32'h1);

    // Timeout, zero is invalid
    write_expect(address_of(MapTimeout), 32'h0, 1);
    write_expect(address_of(MapTimeout), 32'h1_0000, 1);
    read_expect(address_of(MapTimeout), 32'(SpecTimeoutReset));
    write_expect(address_of(MapTimeout), 32'h1, 0);
    read_expect(address_of(MapTimeout), 32'h1);

    // Injection into a slice that is not built
    for (int unsigned s = NUM_SLICES; s < MaxSlices; s++) begin
      write_expect(address_of(MapErrInject), 32'h10 | s, 1);
    end
    read_expect(address_of(MapErrInject), 32'h0);

    // Back to the reset values
    write_expect(address_of(MapLfsrSeed, last), 32'(SpecSeedReset), 0);
    write_expect(address_of(MapWayMask, 15), 32'(SpecWayMaskReset), 0);
    write_expect(address_of(MapTrackerLimit), 32'(SpecLimitReset), 0);
    write_expect(address_of(MapTimeout), 32'(SpecTimeoutReset), 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------
  // Flush engine
  // ---------------------------------------------------------------------

  task automatic write_range(logic [39:0] first, logic [39:0] last);
    write_expect(address_of(MapFlushStartLo), 32'(first[25:0]) << 6, 0);
    write_expect(address_of(MapFlushStartHi), 32'(first[39:26]), 0);
    write_expect(address_of(MapFlushEndLo), 32'(last[25:0]) << 6, 0);
    write_expect(address_of(MapFlushEndHi), 32'(last[39:26]), 0);
  endtask

  task automatic wait_flush_idle(int unsigned limit);
    logic [31:0] status;
    int unsigned start;
    start = period;
    do begin
      read_value(address_of(MapFlushStatus), status);
    end while (status[0] && period < start + limit);
    if (status[0]) fail($sformatf("flush still busy after %0d periods", limit));
    idle(FinishSlack);
  endtask

  task automatic test_flush_invalid();
    begin_test("flush_invalid_values");
    write_expect(address_of(MapFlushCtrl), 32'h6, 1);
    write_expect(address_of(MapFlushCtrl), 32'h7, 1);
    read_expect(address_of(MapFlushCtrl), 32'h0);
    write_expect(address_of(MapFlushCtrl), 32'h4, 0);
    read_expect(address_of(MapFlushCtrl), 32'h4);
    write_expect(address_of(MapFlushCtrl), 32'h0, 0);

    // Slices and sets that are not built
    for (int unsigned s = NUM_SLICES; s < MaxSlices; s++) begin
      write_expect(address_of(MapFlushWay), 32'(s), 1);
    end
    if (SETS < 2048) write_expect(address_of(MapFlushWay), 32'(SETS) << 16, 1);
    write_expect(address_of(MapFlushWay), (32'(SETS - 1) << 16) | 32'hF0 | 32'(NUM_SLICES - 1), 0);
    read_expect(address_of(MapFlushWay), (32'(SETS - 1) << 16) | 32'hF0 | 32'(NUM_SLICES - 1));
    write_expect(address_of(MapFlushWay), 32'hF800_FF00, 0);
    read_expect(address_of(MapFlushWay), 32'h0);

    // Reserved address bits read as zero
    write_expect(address_of(MapFlushStartLo), 32'hFFFF_FFFF, 0);
    read_expect(address_of(MapFlushStartLo), 32'hFFFF_FFC0);
    write_expect(address_of(MapFlushStartHi), 32'hFFFF_FFFF, 0);
    read_expect(address_of(MapFlushStartHi), 32'h0000_3FFF);

    // A range that ends below its start, in either half of the address
    write_range(40'h00_0000_0005, 40'h00_0000_0004);
    write_expect(address_of(MapFlushCtrl), 32'h3, 1);
    write_expect(address_of(MapFlushCtrl), 32'h5, 1);
    write_range(40'h01_0000_0000, 40'h00_FFFF_FFFF);
    write_expect(address_of(MapFlushCtrl), 32'h3, 1);
    read_expect(address_of(MapFlushStatus), 32'h0);
    if (maint_valid !== '0) fail("refused start sent a step");

    // The flush-way start ignores the range
    write_expect(address_of(MapFlushCtrl), 32'h1, 0);
    wait_flush_idle(100);
    read_expect(address_of(MapFlushStatus), 32'h2);
    write_expect(address_of(MapFlushStatus), 32'h2, 0);
    read_expect(address_of(MapFlushStatus), 32'h0);
    end_test();
  endtask

  task automatic test_flush_way();
    begin_test("flush_way");
    write_expect(address_of(MapFlushWay),
                 (32'(SETS - 2) << 16) | (32'd5 << 4) | 32'(NUM_SLICES - 1), 0);

    // The slice holds its port busy, so the step waits and a second start is refused
    maint_ready_percent = 0;
    write_expect(address_of(MapFlushCtrl), 32'h1, 0);
    idle(4);
    read_expect(address_of(MapFlushStatus), 32'h1);
    if (maint_valid !== 16'(1) << (NUM_SLICES - 1)) fail("flush way step not offered");
    write_expect(address_of(MapFlushCtrl), 32'h1, 1);
    write_expect(address_of(MapFlushCtrl), 32'h3, 1);
    write_expect(address_of(MapFlushWay), 32'h0000_0030, 0);
    idle(3);
    maint_ready_percent = 100;
    wait_flush_idle(100);
    read_expect(address_of(MapFlushStatus), 32'h2);
    if (steps_taken == 0) fail("no step taken");

    // A memory write error in the step
    done_error_percent = 100;
    write_expect(address_of(MapFlushCtrl), 32'h1, 0);
    wait_flush_idle(100);
    done_error_percent = 0;
    read_expect(address_of(MapFlushStatus), 32'h6);

    // A start clears DONE and ERROR, and W1C clears them one at a time
    write_expect(address_of(MapFlushCtrl), 32'h1, 0);
    wait_flush_idle(100);
    read_expect(address_of(MapFlushStatus), 32'h2);
    done_error_percent = 100;
    write_expect(address_of(MapFlushCtrl), 32'h1, 0);
    wait_flush_idle(100);
    done_error_percent = 0;
    write_expect(address_of(MapFlushStatus), 32'h4, 0);
    read_expect(address_of(MapFlushStatus), 32'h2);
    write_expect(address_of(MapFlushStatus), 32'h2, 0);
    read_expect(address_of(MapFlushStatus), 32'h0);
    end_test();
  endtask

  task automatic test_flush_range();
    logic [39:0] first;
    int unsigned taken_before;
    begin_test("flush_range");

    // Across the boundary of the two address registers, every slice ready
    first = 40'h01_03FF_FFEC;
    write_range(first, first + 40);
    taken_before = steps_taken;
    write_expect(address_of(MapFlushCtrl), 32'h3, 0);
    wait_flush_idle(200);
    read_expect(address_of(MapFlushStatus), 32'h2);
    if (steps_taken - taken_before != 41)
      fail($sformatf("%0d steps for 41 lines", steps_taken - taken_before));

    // CleanInvalid with busy slices and a memory write error in some steps
    maint_ready_percent = 30;
    done_error_percent = 10;
    done_delay_max = 40;
    write_range(40'h00_0000_1000, 40'h00_0000_10FF);
    taken_before = steps_taken;
    write_expect(address_of(MapFlushCtrl), 32'h5, 0);
    idle(20);
    write_expect(address_of(MapFlushCtrl), 32'h5, 1);
    write_range(40'h0, 40'h0);
    wait_flush_idle(5000);
    if (steps_taken - taken_before != 256)
      fail($sformatf("%0d steps for 256 lines", steps_taken - taken_before));
    read_expect(address_of(MapFlushStatus), 32'h6);
    maint_ready_percent = 100;
    done_error_percent = 0;
    done_delay_max = 12;

    // One line
    write_range(40'hFF_FFFF_FFFF, 40'hFF_FFFF_FFFF);
    taken_before = steps_taken;
    write_expect(address_of(MapFlushCtrl), 32'h3, 0);
    wait_flush_idle(100);
    if (steps_taken - taken_before != 1) fail("one-line range did not make one step");
    read_expect(address_of(MapFlushStatus), 32'h2);
    write_expect(address_of(MapFlushStatus), 32'h6, 0);
    end_test();
  endtask

  // Reset in the middle of a range flush, then a start in the first cycle
  task automatic test_flush_reset();
    logic [31:0] rdata;
    logic error;
    begin_test("flush_reset");
    write_range(40'h00_0000_0000, 40'h00_0000_FFFF);
    maint_ready_percent = 50;
    write_expect(address_of(MapFlushCtrl), 32'h5, 0);
    idle(50);
    apply_reset(3);
    maint_ready_percent = 100;
    rst_n = 1'b1;
    transfer(1'b1, address_of(MapFlushCtrl), 32'h3, rdata, error);
    if (access_period != last_reset_period + 2 || error !== 1'b0) begin
      fail("flush start in the first cycle after reset not accepted");
    end
    wait_flush_idle(100);
    read_expect(address_of(MapFlushStatus), 32'h2);
    write_expect(address_of(MapFlushStatus), 32'h2, 0);
    init_done = '1;
    end_test();
  endtask

  // A write whose outcome must reach the victim choice exactly ConfigDelay
  // cycles after its access phase
  task automatic timed_write(int unsigned slice, map_e index, int unsigned element,
                             logic [31:0] data);
    config_t old_setting, new_setting;
    int unsigned old_way, new_way, cycle;
    logic [31:0] rdata;
    logic error;

    old_setting = state;
    new_setting = state;
    case (index)
      MapSliceMode: begin
        new_setting.secure[element] = data[0];
        new_setting.masks[element]  = data[1];
      end
      MapLfsrSeed: new_setting.seed[element] = data[15:0];
      MapWayMask: new_setting.way_mask[element] = data[15:0];
      MapQuota: new_setting.quota[element] = data[4:0];
      default: ;
    endcase
    old_way = reference_victim(old_setting, slice, probe_directed[slice]);
    new_way = reference_victim(new_setting, slice, probe_directed[slice]);
    if (old_way == new_way) fail($sformatf("%s write does not change the victim", map[index].name));

    transfer(1'b1, address_of(index, element), data, rdata, error);
    cycle = access_period;
    while (period < cycle + SpecConfigDelay + 3) @(negedge clk);
    if (error !== 1'b0) fail($sformatf("%s write refused", map[index].name));
    if (way_seen[slice][(cycle+SpecConfigDelay-1)%History] != old_way
        || way_seen[slice][(cycle+SpecConfigDelay)%History] != new_way) begin
      fail($sformatf(
           "%s write in period %0d: ways %0d then %0d at T3 periods +%0d and +%0d, expected %0d then %0d",
           map[index].name,
           cycle,
           way_seen[slice][(cycle+SpecConfigDelay-1)%History],
           way_seen[slice][(cycle+SpecConfigDelay)%History],
           SpecConfigDelay - 1,
           SpecConfigDelay,
           old_way,
           new_way
           ));
    end
  endtask

  task automatic test_config_delay();
    probe_t pattern;
    int unsigned loads_before[NUM_SLICES];

    begin_test("config_delay");

    // Core 1 holds every way of class 0, way 9 has the highest RRPV
    pattern = '0;
    pattern.agent = 5'd0;
    pattern.requester_cls = 4'd0;
    for (int unsigned w = 0; w < Ways; w++) begin
      pattern.core_valid[w] = 16'h0002;
      pattern.rrpv[w] = (w == 9) ? 2'd3 : 2'd0;
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) probe_directed[s] = pattern;
    idle(SpecConfigDelay + 2);

    foreach (loads_before[s]) loads_before[s] = load_pulses[s];
    for (int unsigned pass = 0; pass < 2; pass++) begin
      int unsigned s;
      s = (pass == 0) ? 0 : NUM_SLICES - 1;
      timed_write(s, MapSliceMode, s, 32'h1);  // random tier from 0xACE1, way 1
      timed_write(s, MapLfsrSeed, s, 32'h1236);  // way 6
      timed_write(s, MapQuota, 0, 32'd15);  // shield lost, DRRIP way 9
      timed_write(s, MapQuota, 0, 32'd16);  // way 6 again
      write_expect(address_of(MapWayMask, 0), 32'h0F00, 0);
      idle(SpecConfigDelay + 1);
      timed_write(s, MapSliceMode, s, 32'h3);  // random from way 6 among 8 to 11
      timed_write(s, MapLfsrSeed, s, 32'h000A);  // way 10
      timed_write(s, MapSliceMode, s, 32'h2);  // DRRIP among 8 to 11, way 9
      timed_write(s, MapWayMask, 0, 32'hF000);  // way 12
      timed_write(s, MapSliceMode, s, 32'h0);  // way 9
      write_expect(address_of(MapWayMask, 0), 32'(SpecWayMaskReset), 0);
      write_expect(address_of(MapLfsrSeed, s), 32'(SpecSeedReset), 0);
      idle(SpecConfigDelay + 1);
    end

    // Other configuration fields follow the same timing on cfg_o
    write_expect(address_of(MapTrackerLimit), 32'd7, 0);
    write_expect(address_of(MapTimeout), 32'd100, 0);
    write_expect(address_of(MapScrubCtrl), 32'h1234_0001, 0);
    idle(SpecConfigDelay + 1);
    write_expect(address_of(MapTrackerLimit), 32'(SpecLimitReset), 0);
    write_expect(address_of(MapTimeout), 32'(SpecTimeoutReset), 0);
    write_expect(address_of(MapScrubCtrl), SpecScrubReset, 0);
    idle(SpecConfigDelay + 1);

    // One load pulse per seed write, on its own slice
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      int unsigned want;
      want = (s == 0 || s == NUM_SLICES - 1) ? ((NUM_SLICES == 1) ? 6 : 3) : 0;
      if (load_pulses[s] - loads_before[s] != want) begin
        fail($sformatf(
             "slice %0d: %0d seed loads, expected %0d", s, load_pulses[s] - loads_before[s], want));
      end
    end
    end_test();
  endtask

  task automatic test_seed_load();
    int unsigned earlier [NUM_SLICES];
    int unsigned expected[NUM_SLICES];

    begin_test("seed_load");
    probe_random = 1'b1;
    foreach (earlier[s]) begin
      earlier[s]  = load_pulses[s];
      expected[s] = 0;
    end

    // Back to back on one slice, then on every slice, then refused ones
    write_expect(address_of(MapSliceMode, 0), 32'h1, 0);
    write_expect(address_of(MapLfsrSeed, 0), 32'h0005, 0);
    write_expect(address_of(MapLfsrSeed, 0), 32'h000B, 0);
    expected[0] += 2;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      write_expect(address_of(MapLfsrSeed, s), 32'(16'h1000 + s), 0);
      expected[s]++;
    end
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      write_expect(address_of(MapLfsrSeed, s), 32'h0, 1);
    end
    write_expect(address_of(MapSliceMode, 0), 32'h0, 0);
    idle(SpecConfigDelay + 2);

    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (load_pulses[s] - earlier[s] != expected[s]) begin
        fail($sformatf(
             "slice %0d: %0d seed loads, expected %0d", s, load_pulses[s] - earlier[s], expected[s]
             ));
      end
      read_expect(address_of(MapLfsrSeed, s), 32'(16'h1000 + s));
    end
    probe_random = 1'b0;
    end_test();
  endtask

  task automatic test_injection();
    int unsigned earlier [NUM_SLICES];
    int unsigned expected[NUM_SLICES];

    begin_test("injection");
    foreach (earlier[s]) begin
      earlier[s]  = inject_pulses[s];
      expected[s] = 0;
    end

    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      for (int unsigned kind = 0; kind < 5; kind++) begin
        write_expect(address_of(MapErrInject), 32'(s | (kind << 4)), 0);
        if (kind != 0) expected[s]++;
        read_expect(address_of(MapErrInject), 32'(s | (kind << 4)));
      end
    end

    // Reserved kinds are refused and arm nothing
    for (int unsigned kind = 5; kind < 8; kind++) begin
      write_expect(address_of(MapErrInject), 32'(kind << 4), 1);
      write_expect(address_of(MapErrInject), 32'((NUM_SLICES - 1) | (kind << 4)), 1);
      read_expect(address_of(MapErrInject), 32'((NUM_SLICES - 1) | (4 << 4)));
    end

    // Two arms in a row, then a refused one and reserved bits
    write_expect(address_of(MapErrInject), 32'h20, 0);
    write_expect(address_of(MapErrInject), 32'h40, 0);
    expected[0] += 2;
    if (NUM_SLICES < MaxSlices) write_expect(address_of(MapErrInject), 32'h1F, 1);
    write_expect(address_of(MapErrInject), 32'hFFF8_8031, 0);
    expected[1%NUM_SLICES]++;
    read_expect(address_of(MapErrInject), 32'h31);
    write_expect(address_of(MapErrInject), 32'hFFF8_8080 | 32'(NUM_SLICES - 1) | 32'h40, 0);
    expected[NUM_SLICES-1]++;
    read_expect(address_of(MapErrInject), 32'(NUM_SLICES - 1) | 32'h40);

    // BIT up to the last bit of the kind's code word, with WORD and BEAT read back
    for (int unsigned kind = 1; kind < 5; kind++) begin
      int unsigned width;
      logic [31:0] value;
      width = (kind <= 2) ? SpecTagCodeW : SpecDataCodeW;
      value = 32'((NUM_SLICES - 1) | (kind << 4) | ((width - 1) << 8) | (3 << 16) | (1 << 18));
      write_expect(address_of(MapErrInject), value, 0);
      expected[NUM_SLICES-1]++;
      read_expect(address_of(MapErrInject), value);
      write_expect(address_of(MapErrInject), 32'(kind << 4) | 32'(width << 8), 1);
      write_expect(address_of(MapErrInject), 32'(kind << 4) | 32'h7F00, 1);
      read_expect(address_of(MapErrInject), value);
      value = 32'((kind << 4) | (((kind * 23) % width) << 8) | ((kind % 4) << 16));
      write_expect(address_of(MapErrInject), value, 0);
      expected[0]++;
      read_expect(address_of(MapErrInject), value);
    end

    // Kind 0 takes any BIT and arms nothing
    write_expect(address_of(MapErrInject), 32'h0007_7F00, 0);
    read_expect(address_of(MapErrInject), 32'h0007_7F00);
    idle(SpecConfigDelay + 2);

    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (inject_pulses[s] - earlier[s] != expected[s]) begin
        fail($sformatf(
             "slice %0d: %0d injections armed, expected %0d",
             s,
             inject_pulses[s] - earlier[s],
             expected[s]
             ));
      end
    end
    write_expect(address_of(MapErrInject), 32'h0, 0);
    end_test();
  endtask

  task automatic check_log(error_log_t want);
    logic [31:0] status;
    settle();
    read_value(address_of(MapErrStatus), status);
    if (status[0] !== want.valid || status[8] !== want.overflow
        || (want.valid && status[7:4] !== want.kind) || status[31:9] !== '0
        || status[3:1] !== '0) begin
      fail($sformatf(
           "RegErrStatus 0x%08h, expected valid %b kind %0d overflow %b",
           status,
           want.valid,
           want.kind,
           want.overflow
           ));
    end
    read_expect(address_of(MapErrInfo), info_word(want));
    read_expect(address_of(MapErrAddrLo), want.line[31:0]);
    read_expect(address_of(MapErrAddrHi), 32'(want.line[39:32]));
    read_expect(address_of(MapIrqStatus), (32'(want.valid) << 16) | 32'(counts.irq_status));
  endtask

  task automatic clear_log();
    error_log_t keep;
    keep = error_log;
    write_expect(address_of(MapErrStatus), 32'h1, 0);
    keep.valid = 1'b0;
    keep.overflow = 1'b0;
    check_log(keep);
  endtask

  task automatic test_error_log();
    error_event_t [NUM_SLICES-1:0] events;
    error_log_t want, first;
    error_kind_e kinds[6];
    int unsigned low, high;

    begin_test("error_log");
    kinds = '{EvTagUncorr, EvDataUncorr, EvAxiRead, EvAxiWrite, EvProtocol, EvTimeout};
    low   = (NUM_SLICES > 2) ? 1 : 0;
    high  = NUM_SLICES - 1;

    // Each kind keeps its own fields, the others read as zero
    foreach (kinds[k]) begin
      events = '0;
      events[high] = random_error(kinds[k]);
      pulse_errors(events);
      want = capture(events[high], high);
      check_log(want);
      clear_log();
    end

    // The first error is kept, a later one sets OVERFLOW
    events = '0;
    events[low] = random_error(EvProtocol);
    pulse_errors(events);
    first = capture(events[low], low);
    check_log(first);
    events = '0;
    events[high] = random_error(EvAxiWrite);
    pulse_errors(events);
    first.overflow = 1'b1;
    check_log(first);

    // Read-only info registers and the RO bits of the status ignore writes
    write_expect(address_of(MapErrInfo), 32'h0, 1);
    write_expect(address_of(MapErrStatus), 32'hFFFF_FFFE, 0);
    write_expect(address_of(MapIrqStatus), 32'h0001_0000, 0);
    check_log(first);
    clear_log();

    // Several slices in one cycle: the lowest is logged, OVERFLOW set
    events = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      events[s] = random_error((s % 2 == 0) ? EvTimeout : EvDataUncorr);
    end
    events[0] = '0;
    pulse_errors(events);
    want = capture(events[(NUM_SLICES>1)?1 : 0], (NUM_SLICES > 1) ? 1 : 0);
    want.overflow = (NUM_SLICES > 2);
    check_log(want);
    clear_log();

    // Corrected errors are counted, never logged, and set no OVERFLOW
    events = '0;
    events[0] = random_error(EvTagCorrected);
    events[high] = random_error(EvTagUncorr);
    if (NUM_SLICES > 2) events[low] = random_error(EvDataCorrected);
    pulse_errors(events);
    want = capture(events[high], high);
    check_log(want);
    events = '0;
    events[0] = random_error(EvDataCorrected);
    pulse_errors(events);
    check_log(want);
    clear_log();
    end_test();
  endtask

  // A clear and a new error close together: the new error is either logged
  // whole or taken as before the clear, never lost when it arrives in the
  // clear's access cycle or later
  task automatic test_clear_race();
    error_event_t [NUM_SLICES-1:0] old_events, new_events;
    error_log_t old_entry, new_entry;
    logic [31:0] status, info, address_low;
    int offset_first_logged;

    begin_test("clear_race");
    offset_first_logged = 100;
    for (int offset = -8; offset <= 4; offset++) begin
      int unsigned wait_write, wait_event;
      old_events = '0;
      old_events[0] = random_error(EvTagUncorr);
      pulse_errors(old_events);
      old_entry = capture(old_events[0], 0);
      check_log(old_entry);

      new_events = '0;
      new_events[NUM_SLICES-1] = random_error(EvAxiRead);
      new_entry = capture(new_events[NUM_SLICES-1], NUM_SLICES - 1);
      wait_write = (offset < -1) ? -(offset + 1) : 0;
      wait_event = wait_write + 1 + offset;

      log_unknown = 1;
      fork
        begin
          idle(wait_write);
          write_expect(address_of(MapErrStatus), 32'h1, 0);
        end
        begin
          idle(wait_event);
          pulse_errors(new_events);
        end
      join
      settle_until = period + SettlePeriods;
      settle();
      read_value(address_of(MapErrStatus), status);
      read_value(address_of(MapErrInfo), info);
      read_value(address_of(MapErrAddrLo), address_low);

      if (status == status_word(
              new_entry
          ) && info == info_word(
              new_entry
          ) && address_low == new_entry.line[31:0]) begin
        error_log = new_entry;
        if (offset < offset_first_logged) offset_first_logged = offset;
      end else if (status[0] == 1'b0 && status[8] == 1'b0 && info == info_word(old_entry)) begin
        error_log = old_entry;
        error_log.valid = 1'b0;
        error_log.overflow = 1'b0;
        if (offset >= 0) fail($sformatf("error in the clear's cycle %0d lost", offset));
        if (offset_first_logged < offset) begin
          fail($sformatf("error at %0d lost after one at %0d was kept", offset, offset_first_logged
               ));
        end
      end else begin
        fail($sformatf(
             "offset %0d: status 0x%08h info 0x%08h, neither outcome", offset, status, info));
        error_log.valid = status[0];
      end
      log_unknown = 0;
      if (error_log.valid) clear_log();
    end

    // Two new errors in the clear's cycle: the lower slice, with OVERFLOW
    if (NUM_SLICES > 1) begin
      old_events = '0;
      old_events[0] = random_error(EvProtocol);
      pulse_errors(old_events);
      check_log(capture(old_events[0], 0));
      new_events = '0;
      new_events[1] = random_error(EvTimeout);
      new_events[NUM_SLICES-1] = random_error(EvAxiWrite);
      fork
        write_expect(address_of(MapErrStatus), 32'h1, 0);
        begin
          idle(1);
          pulse_errors(new_events);
        end
      join
      new_entry = capture(new_events[1], 1);
      new_entry.overflow = 1'b1;
      check_log(new_entry);
      clear_log();
    end
    end_test();
  endtask

  task automatic test_error_interrupt();
    error_event_t [NUM_SLICES-1:0] events;
    begin_test("error_interrupt");
    write_expect(address_of(MapIrqEnable), 32'h0, 0);
    events = '0;
    events[NUM_SLICES-1] = random_error(EvDataUncorr);
    pulse_errors(events);
    settle();
    if (irq_error !== 1'b0) fail("irq_error_o raised while disabled");
    read_expect(address_of(MapIrqStatus), 32'h0001_0000);

    write_expect(address_of(MapIrqEnable), 32'h0001_0000, 0);
    if (irq_error !== 1'b1) fail("irq_error_o not raised after enable");
    read_expect(address_of(MapIrqEnable), 32'h0001_0000);

    // Only RegErrStatus clears the error
    write_expect(address_of(MapIrqStatus), 32'hFFFF_FFFF, 0);
    if (irq_error !== 1'b1) fail("RegIrqStatus write cleared the error interrupt");
    write_expect(address_of(MapErrStatus), 32'h0, 0);
    if (irq_error !== 1'b1) fail("writing 0 to VALID cleared the error interrupt");
    write_expect(address_of(MapErrStatus), 32'h1, 0);
    if (irq_error !== 1'b0) fail("irq_error_o still high after clear");

    // Raised by an error while enabled, then dropped by disabling
    events = '0;
    events[0] = random_error(EvTimeout);
    pulse_errors(events);
    settle();
    if (irq_error !== 1'b1) fail("irq_error_o not raised by an error while enabled");
    write_expect(address_of(MapIrqEnable), 32'h0, 0);
    if (irq_error !== 1'b0) fail("irq_error_o still high after disable");
    write_expect(address_of(MapErrStatus), 32'h1, 0);
    end_test();
  endtask

  task automatic test_counters();
    error_event_t [NUM_SLICES-1:0] events;
    begin_test("corrected_counts");

    // Counting from several slices at once
    write_expect(address_of(MapTagCorrCount), 32'd5, 0);
    write_expect(address_of(MapDataCorrCount), 32'd0, 0);
    for (int unsigned k = 0; k < 200; k++) begin
      events = '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        randcase
          1: events[s] = random_error(EvTagCorrected);
          1: events[s] = random_error(EvDataCorrected);
          2: ;
        endcase
      end
      pulse_errors(events);
    end
    settle();
    read_expect(address_of(MapTagCorrCount), tag_count);
    read_expect(address_of(MapDataCorrCount), data_count);

    // Saturation, with every slice reporting in the same cycles
    write_expect(address_of(MapTagCorrCount), 32'hFFFF_FFF0, 0);
    write_expect(address_of(MapDataCorrCount), 32'hFFFF_FFFE, 0);
    idle(SettlePeriods);
    for (int unsigned k = 0; k < 20; k++) begin
      events = '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        events[s] = random_error((k % 2 == 0) ? EvTagCorrected : EvDataCorrected);
      end
      pulse_errors(events);
    end
    settle();
    read_expect(address_of(MapTagCorrCount), 32'hFFFF_FFFF);
    read_expect(address_of(MapDataCorrCount), 32'hFFFF_FFFF);
    check_log(error_log);

    write_expect(address_of(MapTagCorrCount), 32'h0, 0);
    write_expect(address_of(MapDataCorrCount), 32'h0, 0);
    read_expect(address_of(MapTagCorrCount), 32'h0);
    read_expect(address_of(MapDataCorrCount), 32'h0);
    end_test();
  endtask

  // Events the slices dropped, reported with or without an event beside them
  task automatic test_drop_count();
    error_event_t [NUM_SLICES-1:0] events;
    int unsigned total;
    begin_test("drop_count");
    write_expect(address_of(MapErrDropCount), 32'd3, 0);
    total = 3;
    for (int unsigned k = 0; k < 50; k++) begin
      events = '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if ($urandom_range(1, 0)) events[s] = random_error(EvTagCorrected);
        events[s].dropped = 4'($urandom_range(15, 0));
        total += events[s].dropped;
      end
      pulse_errors(events);
    end
    settle();
    read_expect(address_of(MapErrDropCount), total);
    read_expect(address_of(MapTagCorrCount), tag_count);

    // Every slice at once with the log clear: one logged, the rest counted,
    // then again with the log full
    clear_log();
    write_expect(address_of(MapErrDropCount), 32'd0, 0);
    events = '0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) events[s] = random_error(EvProtocol);
    pulse_errors(events);
    settle();
    read_expect(address_of(MapErrDropCount), NUM_SLICES - 1);
    pulse_errors(events);
    settle();
    read_expect(address_of(MapErrDropCount), 2 * NUM_SLICES - 1);
    read_expect(address_of(MapErrStatus), 32'h171);
    clear_log();

    // Saturation, every slice at the field's maximum
    write_expect(address_of(MapErrDropCount), 32'hFFFF_FF00, 0);
    idle(SettlePeriods);
    for (int unsigned k = 0; k < 20; k++) begin
      events = '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) events[s].dropped = 4'hF;
      pulse_errors(events);
    end
    settle();
    read_expect(address_of(MapErrDropCount), 32'hFFFF_FFFF);
    write_expect(address_of(MapErrDropCount), 32'h0, 0);
    read_expect(address_of(MapErrDropCount), 32'h0);
    check_log(error_log);
    end_test();
  endtask

  // Beats the router dropped for a missing slice: logged as protocol errors
  // with the error interrupt, ranked after the slices, and the others of the
  // same cycle counted
  task automatic test_router_drops();
    error_event_t [NUM_SLICES-1:0] events;
    route_error_t drops;
    error_log_t want;
    int unsigned total;
    begin_test("router_drops");
    write_expect(address_of(MapIrqEnable), 32'h0001_0000, 0);
    write_expect(address_of(MapErrDropCount), 32'd0, 0);
    total = 0;

    // One drop with the log clear
    events = '0;
    drops  = random_drop(0);
    drops.agent = 5'd9;
    pulse_with_drops(events, drops);
    want = route_capture(drops);
    check_log(want);
    if (irq_error !== 1'b1) fail("irq_error_o not raised by a router drop");
    read_expect(address_of(MapErrDropCount), 0);

    // With the log full every drop is counted
    drops = random_drop(5);
    pulse_with_drops(events, drops);
    total += 6;
    want.overflow = 1'b1;
    check_log(want);
    read_expect(address_of(MapErrDropCount), total);
    clear_log();

    // Several drops in one cycle with the log clear
    drops = random_drop(2 * NumAgents - 2);
    pulse_with_drops(events, drops);
    total += 2 * NumAgents - 2;
    want = route_capture(drops);
    want.overflow = 1'b1;
    check_log(want);
    read_expect(address_of(MapErrDropCount), total);
    clear_log();

    // A slice's error in the same cycle is logged first
    events[NUM_SLICES-1] = random_error(EvTimeout);
    drops = random_drop(0);
    pulse_with_drops(events, drops);
    total += 1;
    want = capture(events[NUM_SLICES-1], NUM_SLICES - 1);
    want.overflow = 1'b1;
    check_log(want);
    read_expect(address_of(MapErrDropCount), total);
    clear_log();

    // Drops and slice events every cycle
    for (int unsigned k = 0; k < 100; k++) begin
      events = '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if ($urandom_range(3, 0) == 0) events[s] = random_error(EvProtocol);
      end
      drops = $urandom_range(1, 0) ? random_drop($urandom_range(2 * NumAgents - 2, 0)) : '0;
      pulse_with_drops(events, drops);
    end
    settle();
    read_expect(address_of(MapErrDropCount), drop_count);
    check_log(error_log);
    clear_log();
    write_expect(address_of(MapIrqEnable), 32'h0, 0);
    end_test();
  endtask

  function automatic logic [31:0] random_data(map_e index);
    randcase
      1: return $urandom;
      1: return 32'($urandom_range(20, 0));
      2: begin
        case (index)
          MapRandThresh, MapXcoreThresh: return 32'($urandom_range(70, 0));
          MapWindowLength: return 32'($urandom_range(40, 0));
          MapRandCount, MapXcoreCount: begin
            return $urandom_range(1, 0) ? 32'($urandom_range(8, 0)) :
                32'hFFFF_FFFF - 32'($urandom_range(20, 0));
          end
          MapQuota: return 32'($urandom_range(17, 0));
          MapWayMask: return 32'($urandom_range(16'hFFFF, 0));
          MapSliceMode: return 32'($urandom_range(3, 0));
          MapErrStatus: return 32'h0;
          default: return $urandom;
        endcase
      end
    endcase
  endfunction

  task automatic test_random(int unsigned transfers);
    logic [31:0] rdata;
    logic error;
    map_e index;
    int unsigned element;

    begin_test("random_traffic");
    probe_random  = 1'b1;
    events_random = 1'b1;
    for (int unsigned k = 0; k < transfers; k++) begin
      logic [15:0] address;
      randcase
        1: address = 16'($urandom);
        1: address = 16'($urandom_range(16'h07FF, 0));
        8: begin
          index = map_e'($urandom_range(MapCount - 1, 0));
          if ($urandom_range(4, 0) == 0) index = MapSliceMode;
          if ($urandom_range(4, 0) == 0) index = MapQuota;
          element = $urandom_range(map[index].count - 1, 0);
          if (index inside {MapWayMask, MapQuota}) element = $urandom_range(3, 0);
          address = address_of(index, element);
        end
      endcase
      void'(decode(address, index, element));
      transfer($urandom_range(1, 0), address, random_data(index), rdata, error);
      idle($urandom_range(2, 0) == 0 ? $urandom_range(3, 1) : 0);
    end
    events_random = 1'b0;
    @(negedge clk);
    victim_event = '0;
    idle(SpecConfigDelay + 2);
    probe_random = 1'b0;
    if (crossings_seen == 0) fail("no threshold crossing in random traffic");
    end_test();
  endtask

  // Reset in the middle of transfers and with writes still in the delay
  // line, then an access in the first cycle after it
  task automatic test_reset_in_traffic();
    error_event_t [NUM_SLICES-1:0] events;
    logic [31:0] rdata;
    logic error;

    begin_test("reset_in_traffic");
    probe_random = 1'b1;
    write_expect(address_of(MapIrqEnable), 32'h0001_0000, 0);
    events = '0;
    events[0] = random_error(EvAxiRead);
    events[NUM_SLICES-1] = random_error(EvTagCorrected);
    pulse_errors(events);
    settle();
    write_expect(address_of(MapSliceMode, 0), 32'h3, 0);
    write_expect(address_of(MapLfsrSeed, NUM_SLICES - 1), 32'h4321, 0);

    // Setup of a write, then reset during its access phase
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = address_of(MapQuota, 2);
    pwdata = 32'd3;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    @(negedge clk);
    apply_reset(4);
    if (irq_error !== 1'b0) fail("irq_error_o high after reset");

    // Write in the first cycle after release, then check everything else
    rst_n = 1'b1;
    transfer(1'b1, address_of(MapWayMask, 1), 32'h00FF, rdata, error);
    if (access_period != last_reset_period + 2 || error !== 1'b0) begin
      fail("first write after reset not accepted in its first cycle");
    end
    read_expect(address_of(MapWayMask, 1), 32'h00FF);
    write_expect(address_of(MapWayMask, 1), 32'(SpecWayMaskReset), 0);
    check_reset_values();
    probe_random = 1'b0;
    init_done = '1;
    end_test();
  endtask

  // ---------------------------------------------------------------------
  // Victim event counts
  // ---------------------------------------------------------------------

  // Events that reach the count update of period `update`
  task automatic events_at(int unsigned update, victim_event_t [NUM_SLICES-1:0] events);
    while (period < update - CountLag) @(negedge clk);
    if (period != update - CountLag) fail($sformatf("events for update %0d driven late", update));
    victim_event = events;
    @(negedge clk);
    victim_event = '0;
  endtask

  // A write, with events in the update `offset` periods after its access phase
  task automatic write_with_events(logic [15:0] address, logic [31:0] data,
                                   victim_event_t [NUM_SLICES-1:0] events, int offset);
    int unsigned setup_period;
    logic [31:0] rdata;
    logic error;
    setup_period = period + 2;
    fork
      events_at(32'(int'(setup_period) + 1 + offset), events);
      begin
        while (period < setup_period) @(negedge clk);
        transfer(1'b1, address, data, rdata, error);
        if (error !== 1'b0) fail($sformatf("write 0x%04h refused", address));
      end
    join
  endtask

  // One event per slice, all for one count, agents from `first_agent` on
  function automatic victim_event_t [NUM_SLICES-1:0] every_slice(
      int unsigned first_agent, int unsigned cls, victim_tier_e tier, core_vec_t holders);
    victim_event_t [NUM_SLICES-1:0] events;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      events[s] =
          victim(first_agent + s < NumAgents ? first_agent + s : first_agent, cls, tier, holders);
    end
    return events;
  endfunction

  task automatic expect_count(map_e index, int unsigned element, logic [31:0] value);
    idle(CountLag + 1);
    read_expect(address_of(index, element), value);
  endtask

  task automatic test_crossing();
    victim_event_t [NUM_SLICES-1:0] events;
    begin_test("count_crossing");
    write_expect(address_of(MapIrqEnable), 32'h0000_FFFF, 0);
    write_expect(address_of(MapRandThresh, 1), 32'd3, 0);

    // Every slice in one update, the third event crosses
    events_at(period + CountLag + 1, every_slice(0, 1, TierRandom, '0));
    expect_count(MapRandCount, 1, NUM_SLICES);
    read_expect(address_of(MapRandAlarm), 32'h2);
    read_expect(address_of(MapIrqStatus), 32'h4);
    if (irq_core !== 16'h0004) fail($sformatf("irq_core_o 0x%04h after crossing", irq_core));
    read_expect(address_of(MapXcoreCount, 1), 32'h0);
    read_expect(address_of(MapCausedCount, 2), 32'h0);

    // Already above the threshold: no second crossing
    write_expect(address_of(MapRandAlarm), 32'h2, 0);
    write_expect(address_of(MapIrqStatus), 32'h4, 0);
    events_at(period + CountLag + 1, every_slice(3, 1, TierRandom, '0));
    expect_count(MapRandCount, 1, 2 * NUM_SLICES);
    read_expect(address_of(MapRandAlarm), 32'h0);
    read_expect(address_of(MapIrqStatus), 32'h0);

    // Disabled core interrupts still set their status
    write_expect(address_of(MapIrqEnable), 32'h0, 0);
    write_expect(address_of(MapRandCount, 1), 32'd2, 0);
    events_at(period + CountLag + 1, every_slice(5, 1, TierRandom, '0));
    expect_count(MapRandAlarm, 0, 32'h2);
    read_expect(address_of(MapIrqStatus), 32'h20);
    if (irq_core !== '0) fail("irq_core_o raised while disabled");
    write_expect(address_of(MapIrqEnable), 32'h0000_0020, 0);
    if (irq_core !== 16'h0020) fail("irq_core_o not raised on enable");
    write_expect(address_of(MapIrqStatus), 32'hFFFF_FFFF, 0);
    if (irq_core !== '0) fail("irq_core_o still high after clear");

    // A threshold of 0 never fires
    write_expect(address_of(MapRandAlarm), 32'hFFFF, 0);
    write_expect(address_of(MapRandThresh, 1), 32'd0, 0);
    write_expect(address_of(MapRandCount, 1), 32'd0, 0);
    events_at(period + CountLag + 1, every_slice(0, 1, TierRandom, '0));
    expect_count(MapRandAlarm, 0, 32'h0);

    // Tiers other than the random one leave the random-tier count alone
    write_expect(address_of(MapRandThresh, 1), 32'd1, 0);
    write_expect(address_of(MapRandCount, 1), 32'd0, 0);
    events_at(period + CountLag + 1, every_slice(0, 1, TierUnheld, '0));
    events_at(period + CountLag + 1, every_slice(0, 1, TierOwn, '0));
    expect_count(MapRandCount, 1, 32'h0);
    read_expect(address_of(MapRandAlarm), 32'h0);
    write_expect(address_of(MapRandThresh, 1), 32'd0, 0);
    end_test();
  endtask

  task automatic test_cross_core();
    victim_event_t [NUM_SLICES-1:0] events;
    begin_test("cross_core_and_agents");
    write_expect(address_of(MapIrqEnable), 32'h0000_FFFF, 0);
    write_expect(address_of(MapXcoreThresh, 2), 32'd1, 0);
    write_expect(address_of(MapIoIrqCore), 32'd5, 0);

    // The I/O agent's crossing goes to RegIoIrqCore
    events = '0;
    events[NUM_SLICES-1] = victim(IoAgent, 2, TierUnheld, 16'h0003);
    events_at(period + CountLag + 1, events);
    expect_count(MapXcoreCount, 2, 32'd1);
    read_expect(address_of(MapXcoreAlarm), 32'h4);
    read_expect(address_of(MapIrqStatus), 32'h20);
    read_expect(address_of(MapCausedCount, IoAgent), 32'd1);
    read_expect(address_of(MapReceivedCount, 0), 32'd1);
    read_expect(address_of(MapReceivedCount, 1), 32'd1);
    read_expect(address_of(MapReceivedCount, IoAgent), 32'd0);
    read_expect(address_of(MapRandCount, 2), 32'd0);

    // The requester's own bit is not a back-invalidation
    events = '0;
    events[0] = victim(4, 2, TierRandom, 16'h0010);
    events[NUM_SLICES-1] = victim(4, 2, TierRandom, 16'h0110);
    events_at(period + CountLag + 1, events);
    expect_count(MapXcoreCount, 2, 32'd2);
    read_expect(address_of(MapRandCount, 2), 32'd2);
    read_expect(address_of(MapCausedCount, 4), 32'd1);
    read_expect(address_of(MapReceivedCount, 4), 32'd0);
    read_expect(address_of(MapReceivedCount, 8), 32'd1);

    // Per-agent counts wrap, and a write discards events of its period
    write_expect(address_of(MapCausedCount, 4), 32'hFFFF_FFFF, 0);
    events = '0;
    events[0] = victim(4, 2, TierOwn, 16'h0001);
    events_at(period + CountLag + 1, events);
    expect_count(MapCausedCount, 4, 32'h0);
    write_with_events(address_of(MapReceivedCount, 0), 32'd7, every_slice(4, 3, TierOwn, 16'h0001),
                      0);
    expect_count(MapReceivedCount, 0, 32'd7);
    write_with_events(address_of(MapReceivedCount, IoAgent), 32'd9, every_slice(
                      4, 3, TierOwn, 16'h0001), 1);
    expect_count(MapReceivedCount, IoAgent, 32'd9);
    read_expect(address_of(MapReceivedCount, 0), 32'd7 + NUM_SLICES);

    write_expect(address_of(MapIrqStatus), 32'hFFFF, 0);
    write_expect(address_of(MapXcoreAlarm), 32'hFFFF, 0);
    write_expect(address_of(MapXcoreThresh, 2), 32'd0, 0);
    end_test();
  endtask

  task automatic test_saturation();
    int unsigned batches;
    begin_test("count_saturation");
    write_expect(address_of(MapRandThresh, 0), 32'hFFFF_FFFF, 0);
    write_expect(address_of(MapRandCount, 0), 32'hFFFF_FFF0, 0);
    batches = 20 / NUM_SLICES + 2;
    for (int unsigned k = 0; k < batches; k++) begin
      events_at(period + CountLag, every_slice(0, 0, TierRandom, '0));
    end
    expect_count(MapRandCount, 0, 32'hFFFF_FFFF);
    read_expect(address_of(MapRandAlarm), 32'h1);
    read_expect(address_of(MapIrqStatus), 32'(1) << (14 % NUM_SLICES));

    // Saturated at the threshold, so no second crossing
    write_expect(address_of(MapRandAlarm), 32'h1, 0);
    events_at(period + CountLag + 1, every_slice(0, 0, TierRandom, '0));
    expect_count(MapRandCount, 0, 32'hFFFF_FFFF);
    read_expect(address_of(MapRandAlarm), 32'h0);
    write_expect(address_of(MapIrqStatus), 32'hFFFF, 0);
    write_expect(address_of(MapRandThresh, 0), 32'd0, 0);
    write_expect(address_of(MapRandCount, 0), 32'd0, 0);
    end_test();
  endtask

  task automatic test_plain_write_and_swap();
    begin_test("count_write_and_swap");
    write_expect(address_of(MapRandCount, 1), 32'd50, 0);

    // Events of the write's own period are discarded, later ones add
    write_with_events(address_of(MapRandCount, 1), 32'd100, every_slice(0, 1, TierRandom, '0), 0);
    expect_count(MapRandCount, 1, 32'd100);
    write_with_events(address_of(MapRandCount, 1), 32'd200, every_slice(0, 1, TierRandom, '0), -1);
    expect_count(MapRandCount, 1, 32'd200);
    write_with_events(address_of(MapRandCount, 1), 32'd300, every_slice(0, 1, TierRandom, '0), 1);
    expect_count(MapRandCount, 1, 32'd300 + NUM_SLICES);

    // A write that would cross does not
    write_expect(address_of(MapRandThresh, 1), 32'd400, 0);
    write_expect(address_of(MapRandCount, 1), 32'd500, 0);
    expect_count(MapRandAlarm, 0, 32'h0);

    // The swap keeps the events of its period in the value it returns
    write_expect(address_of(MapRandThresh, 1), 32'd0, 0);
    write_expect(address_of(MapSwapSelect), 32'h01, 0);
    read_expect(address_of(MapSwapSelect), 32'h01);
    write_expect(address_of(MapRandCount, 1), 32'd40, 0);
    write_with_events(address_of(MapSwapData), 32'd1000, every_slice(0, 1, TierRandom, '0), 0);
    expect_count(MapSwapData, 0, 32'd40 + NUM_SLICES);
    read_expect(address_of(MapRandCount, 1), 32'd1000);
    write_with_events(address_of(MapSwapData), 32'd2000, every_slice(0, 1, TierRandom, '0), 1);
    expect_count(MapSwapData, 0, 32'd1000);
    read_expect(address_of(MapRandCount, 1), 32'd2000 + NUM_SLICES);

    // A crossing in the period of a swap is reported, the swap never crosses
    write_expect(address_of(MapSwapSelect), 32'h12, 0);
    write_expect(address_of(MapXcoreThresh, 2), 32'd10, 0);
    write_expect(address_of(MapXcoreCount, 2), 32'd9, 0);
    write_with_events(address_of(MapSwapData), 32'd50, every_slice(0, 2, TierOwn, 16'h8001), 0);
    expect_count(MapSwapData, 0, 32'd9 + NUM_SLICES);
    read_expect(address_of(MapXcoreAlarm), 32'h4);
    write_expect(address_of(MapXcoreAlarm), 32'h4, 0);
    write_with_events(address_of(MapSwapData), 32'd5, '0, 0);
    expect_count(MapXcoreAlarm, 0, 32'h0);
    read_expect(address_of(MapXcoreCount, 2), 32'd5);
    write_expect(address_of(MapIrqStatus), 32'hFFFF, 0);
    write_expect(address_of(MapXcoreThresh, 2), 32'd0, 0);
    end_test();
  endtask

  task automatic test_windows();
    logic [31:0] first, second;
    int unsigned access;
    begin_test("count_windows");

    // A length write closes the current window at once
    read_value(address_of(MapWindowSeq), first);
    write_expect(address_of(MapWindowLength), 32'd99, 0);
    read_expect(address_of(MapWindowSeq), first + 1);
    read_expect(address_of(MapRandCount, 1), 32'd0);
    read_expect(address_of(MapWindowLength), 32'd99);

    // Windows of 100 periods
    read_value(address_of(MapWindowSeq), first);
    idle(398);
    read_value(address_of(MapWindowSeq), second);
    if (second - first != 4) fail($sformatf("%0d windows closed in 400 periods", second - first));

    // Windows of one period: every update starts from zero, and a crossing
    // in the last period of a window is still reported
    write_expect(address_of(MapRandThresh, 3), 32'd2, 0);
    write_expect(address_of(MapWindowLength), 32'd0, 0);
    events_at(period + CountLag + 1, every_slice(9 % NUM_SLICES, 3, TierRandom, '0));
    expect_count(MapRandCount, 3, 32'd0);
    read_expect(address_of(MapRandAlarm), (NUM_SLICES >= 2) ? 32'h8 : 32'h0);
    read_value(address_of(MapWindowSeq), first);
    read_value(address_of(MapWindowSeq), second);
    if (second - first != 2) fail("windows of one period do not close every period");
    write_expect(address_of(MapRandAlarm), 32'hFFFF, 0);

    // Window of 21 periods: events of its last period stay in it
    write_expect(address_of(MapWindowLength), 32'd20, 0);
    access = access_period;
    read_value(address_of(MapWindowSeq), first);
    events_at(access + 21, every_slice(0, 3, TierRandom, '0));
    idle(2);
    read_value(address_of(MapWindowSeq), second);
    if (second != first + 1) fail("window of 21 periods did not close");
    read_expect(address_of(MapRandCount, 3), 32'd0);
    read_expect(address_of(MapRandAlarm), (NUM_SLICES >= 2) ? 32'h8 : 32'h0);
    events_at(access + 30, every_slice(0, 3, TierRandom, '0));
    expect_count(MapRandCount, 3, NUM_SLICES);

    write_expect(address_of(MapRandAlarm), 32'hFFFF, 0);
    write_expect(address_of(MapIrqStatus), 32'hFFFF, 0);
    write_expect(address_of(MapRandThresh, 3), 32'd0, 0);
    write_expect(address_of(MapWindowLength), SpecWindowLengthReset, 0);
    end_test();
  endtask

  // ---------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------

  initial begin
    int unsigned transfers;
    rst_n = 1'b0;
    if (!$value$plusargs("TRANSFERS=%d", transfers)) transfers = 3000;
    reset_reference();
    foreach (load_pulses[s]) begin
      load_pulses[s]   = 0;
      inject_pulses[s] = 0;
    end
    @(negedge clk);

    test_first_access();
    test_init_status();
    test_decode();
    test_read_only();
    test_invalid_values();
    test_flush_invalid();
    test_config_delay();
    test_seed_load();
    test_injection();
    test_error_log();
    test_clear_race();
    test_error_interrupt();
    test_counters();
    test_drop_count();
    test_router_drops();
    test_crossing();
    test_cross_core();
    test_saturation();
    test_plain_write_and_swap();
    test_windows();
    test_flush_way();
    test_flush_range();
    test_flush_reset();
    test_random(transfers);
    test_reset_in_traffic();

    test_name = "end";
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      if (pending_inject[s].size() != 0) fail($sformatf("slice %0d: injection never armed", s));
    end
    if (errors == 0 && tests_failed == 0) begin
      $display("tb_monitor PASSED, %0d periods", period);
    end else begin
      $display("tb_monitor FAILED, %0d errors", errors);
      $fatal(1, "tb_monitor failed");
    end
    $finish;
  end

endmodule
