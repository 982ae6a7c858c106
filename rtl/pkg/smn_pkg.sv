// Semnan widths, port messages and the structs shared between units

package smn_pkg;

  // Agents, classes and ways
  localparam int unsigned NumCores = 16;
  localparam int unsigned NumAgents = 17;
  localparam int unsigned IoAgent = 16;
  localparam int unsigned CoreW = 4;
  localparam int unsigned AgentW = 5;
  localparam int unsigned NumClasses = 16;
  localparam int unsigned ClassW = 4;
  localparam int unsigned Ways = 16;
  localparam int unsigned WayW = 4;

  // Addresses and data
  localparam int unsigned AddrW = 46;
  localparam int unsigned LineOffsetW = 6;
  localparam int unsigned LineAddrW = AddrW - LineOffsetW;
  localparam int unsigned BeatW = 256;
  localparam int unsigned BeatsPerLine = 2;
  localparam int unsigned LineW = BeatW * BeatsPerLine;
  localparam int unsigned BeatBytes = BeatW / 8;

  // Slice numbering as carried in messages, whatever NUM_SLICES is
  localparam int unsigned MaxSlices = 16;
  localparam int unsigned SliceW = 4;

  // Transaction and buffer identifiers
  localparam int unsigned TxnIdW = 8;
  localparam int unsigned MaxTrackers = 64;
  localparam int unsigned TrackerIdW = 6;
  localparam int unsigned HandleW = TrackerIdW + 1;
  localparam int unsigned WbEntries = 40;
  localparam int unsigned WbIdW = 6;

  // Inbound credits per port
  localparam int unsigned ReqCredits = 32;
  localparam int unsigned WdatCredits = 8;
  localparam int unsigned SrspCredits = 8;

  // Requests a slice may still admit from one agent, as told to the router
  localparam int unsigned AllowanceW = 3;

  // AXI4 master per slice
  localparam int unsigned AxiIdW = 6;
  localparam int unsigned AxiAddrW = AddrW;
  localparam int unsigned AxiDataW = BeatW;
  localparam int unsigned AxiStrbW = AxiDataW / 8;

  // APB4
  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  // Victim selection
  localparam int unsigned RrpvW = 2;
  localparam int unsigned PselW = 10;
  localparam int unsigned LfsrW = 16;
  localparam int unsigned QuotaW = 5;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [LineAddrW-1:0] line_addr_t;
  typedef logic [BeatW-1:0] beat_t;
  typedef logic [LineW-1:0] line_t;
  typedef logic [CoreW-1:0] core_id_t;
  typedef logic [AgentW-1:0] agent_id_t;
  typedef logic [ClassW-1:0] class_id_t;
  typedef logic [WayW-1:0] way_t;
  typedef logic [Ways-1:0] way_mask_t;
  typedef logic [NumCores-1:0] core_vec_t;
  typedef logic [NumAgents-1:0] agent_vec_t;
  typedef logic [SliceW-1:0] slice_id_t;
  typedef logic [TxnIdW-1:0] txn_id_t;
  typedef logic [TrackerIdW-1:0] tracker_id_t;
  typedef logic [WbIdW-1:0] wb_id_t;
  typedef logic [RrpvW-1:0] rrpv_t;

  // ---------------------------------------------------------------------
  // Port messages
  // ---------------------------------------------------------------------

  typedef enum logic [3:0] {
    OpReadShared     = 4'd0,
    OpReadUnique     = 4'd1,
    OpCleanUnique    = 4'd2,
    OpReadOnce       = 4'd3,
    OpWriteBackDirty = 4'd4,
    OpEvictClean     = 4'd5,
    OpWriteStash     = 4'd6,
    OpCleanShared    = 4'd7,
    OpCleanInvalid   = 4'd8,
    OpAtomic         = 4'd9
  } opcode_e;

  typedef enum logic [2:0] {
    AtomicAdd  = 3'd0,
    AtomicSwap = 3'd1,
    AtomicCas  = 3'd2,
    AtomicSmax = 3'd3,
    AtomicSmin = 3'd4,
    AtomicUmax = 3'd5,
    AtomicUmin = 3'd6
  } atomic_op_e;

  typedef enum logic {
    AtomicSize32 = 1'b0,
    AtomicSize64 = 1'b1
  } atomic_size_e;

  // Private cache state, as granted in RDAT and RSP and reported in SRSP
  typedef enum logic [1:0] {
    PrivI = 2'd0,
    PrivS = 2'd1,
    PrivE = 2'd2,
    PrivM = 2'd3
  } priv_state_e;

  typedef enum logic [2:0] {
    ErrNone        = 3'd0,
    ErrData        = 3'd1,  // uncorrectable data or AXI read error
    ErrTag         = 3'd2,  // miss in a set with an uncorrectable tag way
    ErrProtocol    = 3'd3,  // illegal request, timeout
    ErrWrite       = 3'd4,  // AXI write error on a clean operation
    ErrUnsupported = 3'd5
  } resp_err_e;

  typedef struct packed {
    opcode_e      opcode;
    addr_t        addr;
    core_id_t     core_id;
    class_id_t    cls;
    txn_id_t      txn_id;
    atomic_op_e   atomic_op;
    atomic_size_e atomic_size;
    core_id_t     stash_target;
  } req_t;

  // The handle names a tracker; its top bit marks snoop data as opposed to
  // the request's own write data
  typedef struct packed {
    logic        snoop;
    tracker_id_t tracker;
  } handle_t;

  typedef struct packed {
    beat_t     data;
    logic      beat;
    slice_id_t slice;
    handle_t   handle;
  } wdat_t;

  typedef enum logic [1:0] {
    SrspSnoop        = 2'd0,
    SrspStashAccept  = 2'd1,
    SrspStashDecline = 2'd2,
    SrspCompAck      = 2'd3
  } srsp_kind_e;

  typedef struct packed {
    srsp_kind_e  kind;
    slice_id_t   slice;
    handle_t     handle;
    priv_state_e state;
    logic        data_follows;
  } srsp_t;

  typedef struct packed {
    beat_t       data;
    logic        beat;
    logic        last;
    txn_id_t     txn_id;
    slice_id_t   slice;
    handle_t     handle;
    priv_state_e state;
    resp_err_e   err;
    logic        stash;
  } rdat_t;

  typedef enum logic [1:0] {
    RspComp     = 2'd0,
    RspDbidResp = 2'd1
  } rsp_kind_e;

  typedef struct packed {
    rsp_kind_e   kind;
    txn_id_t     txn_id;
    slice_id_t   slice;
    handle_t     handle;
    priv_state_e state;
    resp_err_e   err;
  } rsp_t;

  typedef enum logic [1:0] {
    SnpInvalidate = 2'd0,
    SnpShared     = 2'd1,
    SnpStash      = 2'd2
  } snp_kind_e;

  typedef struct packed {
    snp_kind_e  kind;
    line_addr_t line_addr;
    slice_id_t  slice;
    handle_t    handle;
  } snp_t;

  // ---------------------------------------------------------------------
  // Router to slice
  // ---------------------------------------------------------------------

  typedef struct packed {
    req_t      req;
    agent_id_t agent;
  } slice_req_t;

  typedef struct packed {
    wdat_t     wdat;
    agent_id_t agent;
  } slice_wdat_t;

  typedef struct packed {
    srsp_t    srsp;
    core_id_t core;
  } slice_srsp_t;

  // Outbound networks: a slice raises pending[dest] while a whole message
  // for dest is queued; the router grants one destination per slice and
  // cycle, and the slice streams the message from the next cycle on
  typedef struct packed {
    logic      valid;
    agent_id_t agent;
  } grant_t;

  typedef struct packed {
    rdat_t     rdat;
    agent_id_t agent;
  } slice_rdat_t;

  typedef struct packed {
    rsp_t      rsp;
    agent_id_t agent;
  } slice_rsp_t;

  typedef struct packed {
    snp_t     snp;
    core_id_t core;
  } slice_snp_t;

  // ---------------------------------------------------------------------
  // AXI4 master
  // ---------------------------------------------------------------------

  typedef logic [AxiIdW-1:0] axi_id_t;

  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataW-1:0] data;
    logic [AxiStrbW-1:0] strb;
    logic                last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t             id;
    logic [AxiDataW-1:0] data;
    logic [1:0]          resp;
    logic                last;
  } axi_r_t;

  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [2:0] AxiSize32Bytes = 3'd5;

  // ---------------------------------------------------------------------
  // Directory entry
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    LlcInvalid = 2'd0,
    LlcClean   = 2'd1,
    LlcDirty   = 2'd2
  } llc_state_e;

  // Logical view of one way; the tag pipe stores only the tag bits that
  // the build needs, so the tag field is as wide as the smallest layout's
  localparam int unsigned TagMaxW = 30;
  typedef logic [TagMaxW-1:0] tag_t;

  typedef struct packed {
    tag_t       tag;
    llc_state_e state;
    core_vec_t  core_valid;
    logic       owner_valid;
    core_id_t   owner;
    class_id_t  cls;
    rrpv_t      rrpv;
  } dir_entry_t;

  // ---------------------------------------------------------------------
  // Slice modes and configuration, monitor to slices
  // ---------------------------------------------------------------------

  typedef enum logic {
    ModeDrrip  = 1'b0,
    ModeSecure = 1'b1
  } victim_mode_e;

  typedef struct packed {
    victim_mode_e                      mode;
    logic                              masks_on;
    logic [NumClasses-1:0][Ways-1:0]   way_mask;
    logic [NumClasses-1:0][QuotaW-1:0] quota;
    logic [LfsrW-1:0]                  lfsr_seed;
    logic                              lfsr_load;
    logic [TrackerIdW-1:0]             agent_tracker_limit;
    logic [15:0]                       timeout;
    logic                              scrub_enable;
    logic [15:0]                       scrub_interval;
  } slice_cfg_t;

  // Error injection, one shot per arm
  typedef enum logic [2:0] {
    InjectNone       = 3'd0,
    InjectTagSingle  = 3'd1,
    InjectTagDouble  = 3'd2,
    InjectDataDouble = 3'd3,
    InjectDataSingle = 3'd4
  } inject_kind_e;

  // Code word widths an injection can address. The tag entry keeps the line
  // address bits above the slice and set bits and 29 bits of directory state.
  localparam int unsigned DataWordW = 64;
  localparam int unsigned DataCodeW = 72;
  localparam int unsigned InjectBitW = 7;

  localparam int unsigned InjectMaskW = 1 << InjectBitW;

  // Bits an injection inverts in a code word of code_w bits: the chosen bit, and for a two-bit
  // error the next one up, wrapping to bit 0. Callers keep the low code_w bits.
  function automatic logic [InjectMaskW-1:0] inject_flip_mask(
      int unsigned code_w, logic [InjectBitW-1:0] bit_index, logic double_bit);
    logic [InjectMaskW-1:0] mask;
    mask = '0;
    for (int unsigned i = 0; i < InjectMaskW; i++) begin
      if (i < code_w) begin
        mask[i] = (InjectBitW'(i) == bit_index)
            || (double_bit && InjectBitW'((i == 0) ? code_w - 1 : i - 1) == bit_index);
      end
    end
    return mask;
  endfunction

  function automatic int unsigned tag_code_width(int unsigned num_slices, int unsigned sets);
    int unsigned slice_bits;
    int unsigned entry_bits;
    slice_bits = (num_slices > 1) ? unsigned'($clog2(num_slices)) : 0;
    entry_bits = LineAddrW - slice_bits - unsigned'($clog2(sets)) + 29;
    return entry_bits + ((entry_bits <= 57) ? 7 : 8);
  endfunction

  typedef struct packed {
    inject_kind_e          kind;
    logic [InjectBitW-1:0] bit_index;
    logic [1:0]            word;
    logic                  beat;
    logic                  arm;
  } slice_inject_t;

  // ---------------------------------------------------------------------
  // Slice to monitor
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    TierInvalid = 2'd0,
    TierUnheld  = 2'd1,
    TierOwn     = 2'd2,
    TierRandom  = 2'd3
  } victim_tier_e;

  // One record per victim choice that evicts a valid line
  typedef struct packed {
    logic         valid;
    victim_tier_e tier;
    agent_id_t    agent;
    class_id_t    cls;
    core_vec_t    victim_core_valid;
    logic         cross_core;
  } victim_event_t;

  typedef enum logic [3:0] {
    EvNone          = 4'd0,
    EvTagCorrected  = 4'd1,
    EvTagUncorr     = 4'd2,
    EvDataCorrected = 4'd3,
    EvDataUncorr    = 4'd4,
    EvAxiRead       = 4'd5,
    EvAxiWrite      = 4'd6,
    EvProtocol      = 4'd7,
    EvTimeout       = 4'd8
  } error_kind_e;

  typedef struct packed {
    logic        valid;
    error_kind_e kind;
    logic [10:0] set;
    way_t        way;
    logic        beat;
    line_addr_t  line_addr;
    agent_id_t   agent;
    opcode_e     opcode;
    // Events the sender had to drop, counted whatever valid is
    logic [3:0]  dropped;
  } error_event_t;

  // ---------------------------------------------------------------------
  // Router to monitor
  // ---------------------------------------------------------------------

  // Up to one WDAT and one SRSP beat a port can be dropped in one cycle
  localparam int unsigned RouteDropW = $clog2(2 * NumAgents);

  // WDAT and SRSP beats whose slice field names no slice of the build: the
  // first drop of the cycle with its fields, and how many more there were
  typedef struct packed {
    logic                  valid;
    agent_id_t             agent;
    slice_id_t             slice;
    logic [RouteDropW-1:0] others;
  } route_error_t;

  // Maintenance: flush of one (set, way) or a clean by address, or a scrub
  // step of one (set, way)
  typedef enum logic [1:0] {
    MaintFlushWay     = 2'd0,
    MaintCleanShared  = 2'd1,
    MaintCleanInvalid = 2'd2,
    MaintScrub        = 2'd3
  } maint_kind_e;

  typedef struct packed {
    maint_kind_e kind;
    logic [10:0] set;
    way_t        way;
    line_addr_t  line_addr;
  } maint_req_t;

  typedef struct packed {
    logic valid;
    logic err;
  } maint_done_t;

  // ---------------------------------------------------------------------
  // Address helpers
  // ---------------------------------------------------------------------

  // XOR of the ten 4-bit groups of the line address
  function automatic logic [3:0] slice_hash16(line_addr_t line_addr);
    logic [3:0] folded;
    folded = '0;
    for (int group = 0; group < LineAddrW / 4; group++) begin
      folded ^= line_addr[group*4+:4];
    end
    return folded;
  endfunction

  function automatic slice_id_t slice_of(line_addr_t line_addr, int unsigned slice_bits);
    logic [3:0] hash;
    hash = slice_hash16(line_addr);
    case (slice_bits)
      0: return '0;
      1: return {3'b000, ^hash};
      2: return {2'b00, hash[3:2] ^ hash[1:0]};
      default: return hash;
    endcase
  endfunction

  // ---------------------------------------------------------------------
  // RAM macro choice
  // ---------------------------------------------------------------------

  // One macro a RAM wrapper may tile with: its size and its footprint in
  // units of 0.01 um2
  typedef struct packed {
    int unsigned words;
    int unsigned bits;
    int unsigned area;
  } ram_macro_t;

  localparam int unsigned RamMacroSlots = 4;
  typedef ram_macro_t [RamMacroSlots-1:0] ram_macro_table_t;

  function automatic ram_macro_t ram_macro(int unsigned words, int unsigned bits,
                                           int unsigned area);
    ram_macro_t macro;
    macro.words = words;
    macro.bits  = bits;
    macro.area  = area;
    return macro;
  endfunction

  // Index of the first of `count` macros that tiles a depth-by-width array
  // in the least area
  function automatic int unsigned ram_macro_pick(ram_macro_table_t macros, int unsigned count,
                                                 int unsigned width, int unsigned depth);
    int unsigned best;
    int unsigned best_area;
    int unsigned area;
    best = 0;
    best_area = '1;
    for (int unsigned index = 0; index < count; index++) begin
      area = ((depth + macros[index].words - 1) / macros[index].words) *
          ((width + macros[index].bits - 1) / macros[index].bits) * macros[index].area;
      if (area < best_area) begin
        best_area = area;
        best = index;
      end
    end
    return best;
  endfunction

endpackage
