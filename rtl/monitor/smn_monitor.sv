// Monitor: APB4 registers, slice configuration, error log and interrupts
//
// The APB slave decodes the address in the setup phase and registers the
// read data, the error answer and the decoded write, so the access phase
// always completes at once and every write lands from flops. Configuration
// registers reach the slices through a delay line sized so that a write is
// seen by victim selection exactly ConfigDelay cycles after its access phase.
// Victim events feed the count pipeline, error events the error log, and the
// flush engine sends its steps to the slices' maintenance ports.

`include "smn_assert.svh"

module smn_monitor
  import smn_pkg::*;
  import smn_reg_pkg::*;
#(
    parameter int unsigned NUM_SLICES = 16,
    parameter int unsigned SETS = 2048,
    parameter int unsigned TRACKERS = 48
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [ApbDataW/8-1:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    // Slices
    input  logic          [NUM_SLICES-1:0] init_done_i,
    output slice_cfg_t    [NUM_SLICES-1:0] cfg_o,
    output slice_inject_t [NUM_SLICES-1:0] inject_o,
    output logic          [NUM_SLICES-1:0] maint_valid_o,
    output maint_req_t    [NUM_SLICES-1:0] maint_o,
    input  logic          [NUM_SLICES-1:0] maint_ready_i,
    input  maint_done_t   [NUM_SLICES-1:0] maint_done_i,
    input  victim_event_t [NUM_SLICES-1:0] victim_event_i,
    input  error_event_t  [NUM_SLICES-1:0] error_event_i,

    // Router
    input route_error_t route_error_i,

    // Interrupts
    output logic [NumCores-1:0] irq_core_o,
    output logic                irq_error_o
);

  // The victim selector registers its configuration once before T3, so the
  // monitor adds its register and then ConfigDelay - 2 further stages
  localparam int unsigned SliceInputStages = 1;
  localparam int unsigned CfgStages = ConfigDelay - 1 - SliceInputStages;
  localparam int unsigned LimitMax = TRACKERS - 2;
  localparam int unsigned SliceIdxW = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned TagCodeW = tag_code_width(NUM_SLICES, SETS);

  // ---------------------------------------------------------------------
  // APB phases and address decode
  // ---------------------------------------------------------------------

  logic setup, access;
  logic [9:0] block;
  logic [3:0] index;
  logic [SliceIdxW-1:0] slice_index;

  assign setup = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign block = paddr_i[15:6];
  assign index = paddr_i[5:2];
  assign slice_index = index[SliceIdxW-1:0];

  // Register state
  logic [NUM_SLICES-1:0] secure_q, masks_on_q;
  logic [NUM_SLICES-1:0][LfsrW-1:0] seed_q;
  logic [NUM_SLICES-1:0] seed_load_q;
  logic [NumClasses-1:0][Ways-1:0] way_mask_q;
  logic [NumClasses-1:0][QuotaW-1:0] quota_q;
  logic [TrackerIdW-1:0] tracker_limit_q;
  logic [15:0] timeout_q;
  logic scrub_enable_q;
  logic [15:0] scrub_interval_q;
  err_inject_reg_t inject_q;
  logic irq_enable_error_q;
  logic [NumCores-1:0] irq_enable_core_q;
  logic init_done_all_q;

  // Error log
  logic error_valid, error_overflow;
  error_kind_e error_kind;
  slice_id_t error_slice;
  logic [10:0] error_set;
  way_t error_way;
  logic error_beat;
  agent_id_t error_agent;
  opcode_e error_opcode;
  line_addr_t error_line;
  logic [31:0] tag_corr_count, data_corr_count, drop_count;

  // Counts
  logic [NumClasses-1:0][31:0] rand_thresh, xcore_thresh, rand_count, xcore_count;
  logic [4:0] swap_select;
  logic [31:0] swap_data, window_length, window_seq;
  logic [3:0] io_irq_core;
  logic [NumAgents-1:0][31:0] caused_count, received_count;
  logic [NumCores-1:0] irq_status;
  logic [NumClasses-1:0] rand_alarm, xcore_alarm;

  // Flush
  logic [ 1:0] flush_kind;
  logic [31:0] flush_way_word;
  line_addr_t flush_start, flush_end;
  logic flush_busy, flush_done, flush_error;

  // Decode
  typedef enum logic [3:0] {
    TargetNone,
    TargetSliceMode,
    TargetSeed,
    TargetWayMask,
    TargetQuota,
    TargetTrackerLimit,
    TargetTimeout,
    TargetScrub,
    TargetErrStatus,
    TargetTagCount,
    TargetDataCount,
    TargetDropCount,
    TargetInject,
    TargetIrqEnable,
    TargetCounts,
    TargetFlush
  } target_e;

  logic mapped, read_only, bad_value;
  target_e target;
  // Only the checked fields of a written injection are read in the setup phase
  /* verilator lint_off UNUSEDSIGNAL */
  err_inject_reg_t inject_write_value;
  /* verilator lint_on UNUSEDSIGNAL */
  logic inject_bit_bad;
  count_reg_e count_reg;
  flush_reg_e flush_reg;
  logic [4:0] element;
  logic [ApbDataW-1:0] read_value;
  logic [4:0] agent_index;
  logic caused_word, received_word;

  // The per-agent blocks start on 32-word boundaries, so the agent comes
  // straight from the address and no subtract sits before the read mux
  assign agent_index = paddr_i[6:2];
  assign caused_word = (paddr_i[15:7] == RegCausedCount[15:7]) && (agent_index < 5'(NumAgents));
  assign received_word = (paddr_i[15:7] == RegReceivedCount[15:7]) && (agent_index < 5'(NumAgents));

  function automatic logic [31:0] agent_count(logic [NumAgents-1:0][31:0] counts,
                                              logic [4:0] agent);
    logic [31:0] value;
    value = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (agent == 5'(a)) value = counts[a];
    end
    return value;
  endfunction

  // The injected bit must lie in the kind's code word
  assign inject_write_value = err_inject_reg_t'(pwdata_i);

  always_comb begin
    case (inject_kind_e'(inject_write_value.kind))
      InjectTagSingle, InjectTagDouble:
      inject_bit_bad = 32'(inject_write_value.bit_index) >= TagCodeW;
      InjectDataSingle, InjectDataDouble:
      inject_bit_bad = 32'(inject_write_value.bit_index) >= DataCodeW;
      default: inject_bit_bad = 1'b0;
    endcase
  end

  always_comb begin
    mapped = 1'b0;
    read_only = 1'b0;
    bad_value = 1'b0;
    target = TargetNone;
    count_reg = CountRegNone;
    flush_reg = FlushRegNone;
    element = 5'(index);
    read_value = '0;

    if (paddr_i[1:0] == 2'b00) begin
      if (paddr_i == RegId) begin
        mapped = 1'b1;
        read_only = 1'b1;
        read_value = IdValue;
      end else if (paddr_i == RegStatus) begin
        mapped = 1'b1;
        read_only = 1'b1;
        read_value = {31'b0, init_done_all_q};
      end else if (block == RegSliceMode[15:6]) begin
        if (32'(index) < NUM_SLICES) begin
          mapped = 1'b1;
          target = TargetSliceMode;
          read_value[SliceModeSecureBit] = secure_q[slice_index];
          read_value[SliceModeMasksBit] = masks_on_q[slice_index];
        end
      end else if (block == RegLfsrSeed[15:6]) begin
        if (32'(index) < NUM_SLICES) begin
          mapped = 1'b1;
          target = TargetSeed;
          bad_value = (pwdata_i[LfsrW-1:0] == '0);
          read_value[LfsrW-1:0] = seed_q[slice_index];
        end
      end else if (block == RegWayMask[15:6]) begin
        mapped = 1'b1;
        target = TargetWayMask;
        bad_value = (pwdata_i[Ways-1:0] == '0);
        read_value[Ways-1:0] = way_mask_q[index];
      end else if (block == RegQuota[15:6]) begin
        mapped = 1'b1;
        target = TargetQuota;
        bad_value = (pwdata_i[QuotaW-1:0] > QuotaW'(Ways));
        read_value[QuotaW-1:0] = quota_q[index];
      end else if (block == RegRandThresh[15:6]) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegRandThresh;
        read_value = rand_thresh[index];
      end else if (block == RegXcoreThresh[15:6]) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegXcoreThresh;
        read_value = xcore_thresh[index];
      end else if (block == RegRandCount[15:6]) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegRandCount;
        read_value = rand_count[index];
      end else if (block == RegXcoreCount[15:6]) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegXcoreCount;
        read_value = xcore_count[index];
      end else if (paddr_i == RegSwapSelect) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegSwapSelect;
        read_value = {27'b0, swap_select};
      end else if (paddr_i == RegSwapData) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegSwapData;
        read_value = swap_data;
      end else if (paddr_i == RegWindowLength) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegWindowLength;
        read_value = window_length;
      end else if (paddr_i == RegWindowSeq) begin
        mapped = 1'b1;
        read_only = 1'b1;
        read_value = window_seq;
      end else if (paddr_i == RegIoIrqCore) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegIoIrqCore;
        read_value = {28'b0, io_irq_core};
      end else if (caused_word) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegCaused;
        element = agent_index;
        read_value = agent_count(caused_count, agent_index);
      end else if (received_word) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegReceived;
        element = agent_index;
        read_value = agent_count(received_count, agent_index);
      end else if (paddr_i == RegTrackerLimit) begin
        mapped = 1'b1;
        target = TargetTrackerLimit;
        bad_value = (pwdata_i[TrackerIdW-1:0] == '0) || (32'(pwdata_i[TrackerIdW-1:0]) > LimitMax);
        read_value[TrackerIdW-1:0] = tracker_limit_q;
      end else if (paddr_i == RegTimeout) begin
        mapped = 1'b1;
        target = TargetTimeout;
        bad_value = (pwdata_i[15:0] == '0);
        read_value[15:0] = timeout_q;
      end else if (paddr_i == RegScrubCtrl) begin
        mapped = 1'b1;
        target = TargetScrub;
        read_value = {scrub_interval_q, 15'b0, scrub_enable_q};
      end else if (paddr_i == RegFlushCtrl) begin
        mapped = 1'b1;
        target = TargetFlush;
        flush_reg = FlushRegCtrl;
        bad_value = (pwdata_i[2:1] == 2'd3) || (pwdata_i[0] && flush_busy)
            || (pwdata_i[0] && pwdata_i[2:1] != 2'(MaintFlushWay) && flush_end < flush_start);
        read_value = {29'b0, flush_kind, 1'b0};
      end else if (paddr_i == RegFlushWay) begin
        mapped = 1'b1;
        target = TargetFlush;
        flush_reg = FlushRegWay;
        bad_value = (32'(pwdata_i[3:0]) >= NUM_SLICES) || (32'(pwdata_i[26:16]) >= SETS);
        read_value = flush_way_word;
      end else if (paddr_i == RegFlushStartLo) begin
        mapped = 1'b1;
        target = TargetFlush;
        flush_reg = FlushRegStartLo;
        read_value = {flush_start[25:0], 6'b0};
      end else if (paddr_i == RegFlushStartHi) begin
        mapped = 1'b1;
        target = TargetFlush;
        flush_reg = FlushRegStartHi;
        read_value = {18'b0, flush_start[LineAddrW-1:26]};
      end else if (paddr_i == RegFlushEndLo) begin
        mapped = 1'b1;
        target = TargetFlush;
        flush_reg = FlushRegEndLo;
        read_value = {flush_end[25:0], 6'b0};
      end else if (paddr_i == RegFlushEndHi) begin
        mapped = 1'b1;
        target = TargetFlush;
        flush_reg = FlushRegEndHi;
        read_value = {18'b0, flush_end[LineAddrW-1:26]};
      end else if (paddr_i == RegFlushStatus) begin
        mapped = 1'b1;
        target = TargetFlush;
        flush_reg = FlushRegStatus;
        read_value = {29'b0, flush_error, flush_done, flush_busy};
      end else if (paddr_i == RegErrStatus) begin
        mapped = 1'b1;
        target = TargetErrStatus;
        read_value = {23'b0, error_overflow, error_kind, 3'b0, error_valid};
      end else if (paddr_i == RegErrInfo) begin
        mapped = 1'b1;
        read_only = 1'b1;
        read_value = {
          3'b0, error_set, error_opcode, error_agent, error_beat, error_way, error_slice
        };
      end else if (paddr_i == RegErrAddrLo) begin
        mapped = 1'b1;
        read_only = 1'b1;
        read_value = error_line[31:0];
      end else if (paddr_i == RegErrAddrHi) begin
        mapped = 1'b1;
        read_only = 1'b1;
        read_value = {24'b0, error_line[LineAddrW-1:32]};
      end else if (paddr_i == RegTagCorrCount) begin
        mapped = 1'b1;
        target = TargetTagCount;
        read_value = tag_corr_count;
      end else if (paddr_i == RegDataCorrCount) begin
        mapped = 1'b1;
        target = TargetDataCount;
        read_value = data_corr_count;
      end else if (paddr_i == RegErrDropCount) begin
        mapped = 1'b1;
        target = TargetDropCount;
        read_value = drop_count;
      end else if (paddr_i == RegErrInject) begin
        mapped = 1'b1;
        target = TargetInject;
        bad_value = (32'(inject_write_value.slice) >= NUM_SLICES)
            || (inject_write_value.kind > 3'(InjectDataSingle)) || inject_bit_bad;
        read_value = inject_q;
      end else if (paddr_i == RegIrqStatus) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegIrqStatus;
        read_value = {15'b0, error_valid, irq_status};
      end else if (paddr_i == RegIrqEnable) begin
        mapped = 1'b1;
        target = TargetIrqEnable;
        read_value = {15'b0, irq_enable_error_q, irq_enable_core_q};
      end else if (paddr_i == RegRandAlarm) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegRandAlarm;
        read_value = {16'b0, rand_alarm};
      end else if (paddr_i == RegXcoreAlarm) begin
        mapped = 1'b1;
        target = TargetCounts;
        count_reg = CountRegXcoreAlarm;
        read_value = {16'b0, xcore_alarm};
      end
    end
  end

  // Setup phase: registered answer and write for the access phase
  logic [ApbDataW-1:0] rdata_q, wdata_q;
  logic slverr_q, write_ok_q;
  target_e target_q;
  count_reg_e count_reg_q;
  flush_reg_e flush_reg_q;
  logic [4:0] element_q;
  logic refuse;

  assign refuse = !mapped || (pwrite_i && (read_only || bad_value));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q <= '0;
      slverr_q <= 1'b0;
      write_ok_q <= 1'b0;
      wdata_q <= '0;
      target_q <= TargetNone;
      count_reg_q <= CountRegNone;
      flush_reg_q <= FlushRegNone;
      element_q <= '0;
    end else if (setup) begin
      rdata_q <= (pwrite_i || refuse) ? '0 : read_value;
      slverr_q <= refuse;
      write_ok_q <= pwrite_i && !refuse;
      wdata_q <= pwdata_i;
      target_q <= target;
      count_reg_q <= count_reg;
      flush_reg_q <= flush_reg;
      element_q <= element;
    end else begin
      slverr_q   <= 1'b0;
      write_ok_q <= 1'b0;
    end
  end

  assign prdata_o  = rdata_q;
  assign pready_o  = 1'b1;
  assign pslverr_o = slverr_q;

  // Access phase: the write lands at the end of it
  err_inject_reg_t written_inject;

  always_comb begin
    written_inject = err_inject_reg_t'(wdata_q);
    written_inject.unused_high = '0;
    written_inject.unused_15 = 1'b0;
    written_inject.unused_7 = 1'b0;
  end

  logic write;
  logic [3:0] write_index;
  logic [SliceIdxW-1:0] write_slice;
  assign write = access && write_ok_q;
  assign write_index = element_q[3:0];
  assign write_slice = element_q[SliceIdxW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      secure_q <= '0;
      masks_on_q <= '0;
      seed_q <= {NUM_SLICES{LfsrSeedReset}};
      seed_load_q <= '0;
      way_mask_q <= {NumClasses{WayMaskReset}};
      quota_q <= {NumClasses{QuotaReset}};
      tracker_limit_q <= TrackerLimitReset;
      timeout_q <= TimeoutReset;
      scrub_enable_q <= 1'b0;
      scrub_interval_q <= 16'h00FF;
      inject_q <= '0;
      irq_enable_error_q <= 1'b0;
      irq_enable_core_q <= '0;
      init_done_all_q <= 1'b0;
    end else begin
      seed_load_q <= '0;
      init_done_all_q <= &init_done_i;
      if (write) begin
        case (target_q)
          TargetSliceMode: begin
            secure_q[write_slice]   <= wdata_q[SliceModeSecureBit];
            masks_on_q[write_slice] <= wdata_q[SliceModeMasksBit];
          end
          TargetSeed: begin
            seed_q[write_slice] <= wdata_q[LfsrW-1:0];
            seed_load_q[write_slice] <= 1'b1;
          end
          TargetWayMask: way_mask_q[write_index] <= wdata_q[Ways-1:0];
          TargetQuota: quota_q[write_index] <= wdata_q[QuotaW-1:0];
          TargetTrackerLimit: tracker_limit_q <= wdata_q[TrackerIdW-1:0];
          TargetTimeout: timeout_q <= wdata_q[15:0];
          TargetScrub: begin
            scrub_enable_q   <= wdata_q[0];
            scrub_interval_q <= wdata_q[31:16];
          end
          TargetInject: begin
            inject_q <= written_inject;
          end
          TargetIrqEnable: begin
            irq_enable_core_q  <= wdata_q[NumCores-1:0];
            irq_enable_error_q <= wdata_q[16];
          end
          default: ;
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------
  // Configuration toward the slices
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic [NumClasses-1:0][Ways-1:0]   way_mask;
    logic [NumClasses-1:0][QuotaW-1:0] quota;
    logic [TrackerIdW-1:0]             agent_tracker_limit;
    logic [15:0]                       timeout;
    logic                              scrub_enable;
    logic [15:0]                       scrub_interval;
  } shared_cfg_t;

  typedef struct packed {
    victim_mode_e     mode;
    logic             masks_on;
    logic [LfsrW-1:0] lfsr_seed;
    logic             lfsr_load;
  } own_cfg_t;

  localparam shared_cfg_t SharedReset = '{
      way_mask: {NumClasses{WayMaskReset}},
      quota: {NumClasses{QuotaReset}},
      agent_tracker_limit: TrackerLimitReset,
      timeout: TimeoutReset,
      scrub_enable: 1'b0,
      scrub_interval: 16'h00FF
  };

  localparam own_cfg_t OwnReset = '{
      mode: ModeDrrip,
      masks_on: 1'b0,
      lfsr_seed: LfsrSeedReset,
      lfsr_load: 1'b0
  };

  shared_cfg_t shared_now, shared_out;

  assign shared_now = '{
          way_mask: way_mask_q,
          quota: quota_q,
          agent_tracker_limit: tracker_limit_q,
          timeout: timeout_q,
          scrub_enable: scrub_enable_q,
          scrub_interval: scrub_interval_q
      };

  smn_monitor_delay #(
      .T     (shared_cfg_t),
      .STAGES(CfgStages),
      .RESET (SharedReset)
  ) u_shared_delay (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .data_i(shared_now),
      .data_o(shared_out)
  );

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_cfg
    own_cfg_t own_now, own_out;

    assign own_now = '{
            mode: secure_q[s] ? ModeSecure : ModeDrrip,
            masks_on: masks_on_q[s],
            lfsr_seed: seed_q[s],
            lfsr_load: seed_load_q[s]
        };

    smn_monitor_delay #(
        .T     (own_cfg_t),
        .STAGES(CfgStages),
        .RESET (OwnReset)
    ) u_own_delay (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .data_i(own_now),
        .data_o(own_out)
    );

    always_comb begin
      cfg_o[s].mode = own_out.mode;
      cfg_o[s].masks_on = own_out.masks_on;
      cfg_o[s].way_mask = shared_out.way_mask;
      cfg_o[s].quota = shared_out.quota;
      cfg_o[s].lfsr_seed = own_out.lfsr_seed;
      cfg_o[s].lfsr_load = own_out.lfsr_load;
      cfg_o[s].agent_tracker_limit = shared_out.agent_tracker_limit;
      cfg_o[s].timeout = shared_out.timeout;
      cfg_o[s].scrub_enable = shared_out.scrub_enable;
      cfg_o[s].scrub_interval = shared_out.scrub_interval;
    end
  end

  // Error injection: one pulse to the named slice per accepted write. Each
  // slice's port has flops of its own, kept apart in synthesis, because one
  // flop cannot drive the route to all 16 slices in time. They hold the
  // complement, so that the inverted output of the library's resettable flop
  // drives the port with no inverter behind it.
  logic inject_write;
  assign inject_write = write && (target_q == TargetInject);

  logic [NUM_SLICES-1:0] inject_arm;
  slice_inject_t [NUM_SLICES-1:0] port_inject;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_inject
    (* keep *) slice_inject_t port_inject_n_q;

    assign inject_arm[s] = inject_write && (written_inject.slice == slice_id_t'(s))
        && (inject_kind_e'(written_inject.kind) != InjectNone);
    assign port_inject[s] = '{
            kind: inject_kind_e'(written_inject.kind),
            bit_index: written_inject.bit_index,
            word: written_inject.word,
            beat: written_inject.beat,
            arm: inject_arm[s]
        };

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_inject_n_q <= '1;
      end else begin
        port_inject_n_q <= ~port_inject[s];
      end
    end

    assign inject_o[s] = ~port_inject_n_q;
  end

  // Flush engine
  smn_monitor_flush #(
      .NUM_SLICES(NUM_SLICES),
      .SETS      (SETS)
  ) u_flush (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (write && (target_q == TargetFlush)),
      .write_reg_i  (flush_reg_q),
      .write_data_i (wdata_q),
      .kind_o       (flush_kind),
      .way_word_o   (flush_way_word),
      .start_line_o (flush_start),
      .end_line_o   (flush_end),
      .busy_o       (flush_busy),
      .done_o       (flush_done),
      .error_o      (flush_error),
      .maint_valid_o(maint_valid_o),
      .maint_o      (maint_o),
      .maint_ready_i(maint_ready_i),
      .maint_done_i (maint_done_i)
  );

  // ---------------------------------------------------------------------
  // Error log and interrupts
  // ---------------------------------------------------------------------

  smn_monitor_errors #(
      .NUM_SLICES(NUM_SLICES)
  ) u_errors (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .error_event_i     (error_event_i),
      .route_error_i     (route_error_i),
      .clear_i           (write && (target_q == TargetErrStatus) && wdata_q[0]),
      .tag_count_write_i (write && (target_q == TargetTagCount)),
      .data_count_write_i(write && (target_q == TargetDataCount)),
      .drop_count_write_i(write && (target_q == TargetDropCount)),
      .count_value_i     (wdata_q),
      .valid_o           (error_valid),
      .overflow_o        (error_overflow),
      .kind_o            (error_kind),
      .slice_o           (error_slice),
      .set_o             (error_set),
      .way_o             (error_way),
      .beat_o            (error_beat),
      .agent_o           (error_agent),
      .opcode_o          (error_opcode),
      .line_addr_o       (error_line),
      .tag_count_o       (tag_corr_count),
      .data_count_o      (data_corr_count),
      .drop_count_o      (drop_count)
  );

  assign irq_error_o = error_valid && irq_enable_error_q;

  // ---------------------------------------------------------------------
  // Victim event counts and core interrupts
  // ---------------------------------------------------------------------

  smn_monitor_counts #(
      .NUM_SLICES(NUM_SLICES)
  ) u_counts (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .victim_event_i  (victim_event_i),
      .write_i         (write && (target_q == TargetCounts)),
      .write_reg_i     (count_reg_q),
      .write_index_i   (element_q),
      .write_data_i    (wdata_q),
      .rand_thresh_o   (rand_thresh),
      .xcore_thresh_o  (xcore_thresh),
      .rand_count_o    (rand_count),
      .xcore_count_o   (xcore_count),
      .swap_select_o   (swap_select),
      .swap_data_o     (swap_data),
      .window_length_o (window_length),
      .window_seq_o    (window_seq),
      .io_irq_core_o   (io_irq_core),
      .caused_count_o  (caused_count),
      .received_count_o(received_count),
      .irq_status_o    (irq_status),
      .rand_alarm_o    (rand_alarm),
      .xcore_alarm_o   (xcore_alarm)
  );

  assign irq_core_o = irq_status & irq_enable_core_q;

  // Byte strobes and protection are not used, every write is a whole word
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  assign unused = ^{pstrb_i, pprot_i};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

  `SMN_ASSERT_KNOWN(PselKnown, psel_i)
  `SMN_ASSERT_VALID_KNOWN(ApbKnown, psel_i, {penable_i, pwrite_i, paddr_i})
  `SMN_ASSERT_VALID_KNOWN(WdataKnown, psel_i && pwrite_i, pwdata_i)
  `SMN_ASSERT(AccessAfterSetup, access |-> $past(setup))
  `SMN_ASSERT(SetupThenAccess, setup |=> access)
  `SMN_ASSERT(StableInAccess, access |-> $stable(paddr_i) && $stable(pwrite_i) && $stable(pwdata_i))
  `SMN_ASSERT(ErrorOnlyInAccess, pslverr_o |-> access)
  `SMN_ASSERT(InjectKindDefined, inject_q.kind <= 3'(InjectDataSingle))
  `SMN_ASSERT(InjectUnusedZero,
              inject_q.unused_high == '0 && inject_q.unused_15 == 1'b0 && inject_q.unused_7 == 1'b0)
  `SMN_ASSERT_INIT(DelayFits, ConfigDelay >= 2 + SliceInputStages)
  `SMN_ASSERT_INIT(SlicesFit, NUM_SLICES <= MaxSlices)
  `SMN_ASSERT_INIT(AgentBlocksAligned,
                   RegCausedCount[6:0] == '0 && RegReceivedCount[6:0] == '0 && NumAgents <= 32)

endmodule
