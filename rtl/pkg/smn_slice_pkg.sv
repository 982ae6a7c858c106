// Structs passed between the units inside one slice

package smn_slice_pkg;

  import smn_pkg::*;

  localparam int unsigned SetMaxW = 11;
  localparam int unsigned TagBanks = 4;
  localparam int unsigned DataBanks = 4;
  localparam int unsigned ReservedTrackers = 2;

  typedef logic [SetMaxW-1:0] set_t;

  // A holder of a line lock: a tracker or a writeback buffer entry
  typedef struct packed {
    logic        wb;
    tracker_id_t id;
  } holder_t;

  // ---------------------------------------------------------------------
  // Arbiter to tag pipe (stage A to T1)
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    PassLookup   = 2'd0,  // new request or woken retry
    PassComplete = 2'd1,  // tracker writes its final directory state
    PassMaint    = 2'd2,  // flush or clean of one way or address
    PassInit     = 2'd3   // reset walk, writes a whole row invalid
  } pass_kind_e;

  // Update of one locked way by a completion pass; the RRPV is left alone
  // so that aging done by other passes in the meantime survives
  typedef struct packed {
    llc_state_e state;
    core_vec_t  core_valid;
    logic       owner_valid;
    core_id_t   owner;
  } way_update_t;

  typedef struct packed {
    pass_kind_e   kind;
    tracker_id_t  tracker;
    opcode_e      opcode;
    line_addr_t   line_addr;
    set_t         set;
    agent_id_t    agent;
    class_id_t    cls;
    txn_id_t      txn_id;
    logic         illegal;     // a request field failed the port checks, ErrProtocol
    maint_kind_e  maint_kind;
    way_t         way;
    way_update_t  update;
  } pass_t;

  // ---------------------------------------------------------------------
  // Tag pipe and the lock table (retry chains)
  // ---------------------------------------------------------------------

  // Query in T2, answer registered into T3
  typedef struct packed {
    line_addr_t  line_addr;
    set_t        set;
    tracker_id_t tracker;
  } lock_query_t;

  typedef struct packed {
    logic      line_locked;
    holder_t   tail;
    way_mask_t way_locked;
  } lock_answer_t;

  // ---------------------------------------------------------------------
  // Directory decision, combinational, used by the tag pipe in T3
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic        write_way;    // write new_entry into the hit or fill way
    dir_entry_t  new_entry;    // tag and RRPV are filled by the tag pipe
    logic        allocate;     // a miss that takes a way
    logic        error;        // complete at once with err, no allocation
    resp_err_e   err;
    logic        snoop;        // snoop the requested line's holders
    snp_kind_e   snoop_kind;
    core_vec_t   snoop_mask;
    logic        read_array;   // hit whose array data goes to the requester
    logic        read_memory;  // AXI read of the requested line
    logic        want_wdat;    // DBIDResp, then write data
    priv_state_e grant;
    logic        send_comp;    // answer with RSP Comp (grant, err), no data
    logic        expect_ack;   // the flow ends with CompAck
    logic        write_memory; // clean: write the line to memory if Dirty after the snoops
  } dir_action_t;

  // ---------------------------------------------------------------------
  // Tag pipe result in T5, to the trackers and the lock table
  // ---------------------------------------------------------------------

  typedef enum logic [2:0] {
    OutcomeDone      = 3'd0,  // hit, miss or completion carried out
    OutcomePark      = 3'd1,  // line locked, wait behind park_holder
    OutcomeParkWay   = 3'd2,  // winning tier all locked, wait behind that way's line
    OutcomeReplay    = 3'd3,  // issue the pass again (lock released meanwhile, no writeback entry)
    OutcomeError     = 3'd4   // answered with an error, nothing allocated
  } outcome_e;

  typedef struct packed {
    logic         valid;
    pass_kind_e   kind;
    tracker_id_t  tracker;
    opcode_e      opcode;
    line_addr_t   line_addr;
    set_t         set;
    agent_id_t    agent;
    class_id_t    cls;
    outcome_e     outcome;
    logic         hit;
    way_t         way;          // hit way or fill way
    dir_entry_t   old_entry;    // the way's entry before this pass
    dir_action_t  action;
    // victim of a miss
    logic         victim_valid; // a valid line is evicted
    line_addr_t   victim_line;
    dir_entry_t   victim_entry;
    logic         victim_wb;    // a writeback entry was taken for it
    wb_id_t       victim_wb_id;
    // where a parked pass waits
    holder_t      park_holder;
    line_addr_t   park_line;
  } lookup_result_t;

  // ---------------------------------------------------------------------
  // Trackers, arbiter and lock table
  // ---------------------------------------------------------------------

  typedef struct packed {
    tracker_id_t tracker;
    slice_req_t  request;
    logic        maint;
    maint_req_t  maint_req;
  } tracker_alloc_t;

  // Release of all the tracker's locks; keep_way hands its way lock to the
  // successor on the requested line, because that line stays in the way
  typedef struct packed {
    tracker_id_t tracker;
    logic        keep_way;
  } lock_release_t;

  // ---------------------------------------------------------------------
  // Snoop engine
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    SinkLineBuffer = 2'd0,
    SinkWriteback  = 2'd1,
    SinkDrop       = 2'd2
  } snoop_sink_e;

  typedef struct packed {
    tracker_id_t tracker;
    snp_kind_e   kind;
    line_addr_t  line_addr;
    core_vec_t   cores;
    snoop_sink_e sink;
    wb_id_t      wb_id;
    opcode_e     opcode;       // request served, for the timeout record
  } snoop_request_t;

  typedef struct packed {
    tracker_id_t tracker;
    logic        dirty;        // data arrived in the sink
    core_vec_t   kept;         // cores that answered S, or accepted the stash
    logic        error;        // an unexpected answer was dropped
  } snoop_done_t;

  // Handshake at an agent's port of a message that asks for an answer (a
  // snoop, a DBIDResp or the Comp of a CleanUnique), reported to the slice
  // that sent it
  typedef struct packed {
    logic        valid;
    tracker_id_t tracker;
  } taken_t;

  // The same for the last RDAT beat of a line that a CompAck answers. A
  // line of a read whose memory read failed looks like a ReadOnce's, so the
  // tracker also matches the transaction ID.
  typedef struct packed {
    logic        valid;
    logic        stash;
    txn_id_t     txn_id;
    tracker_id_t tracker;
  } rdat_taken_t;

  // Writeback entry taken by a tracker for a clean operation's memory write
  typedef struct packed {
    tracker_id_t tracker;
    line_addr_t  line_addr;
  } wb_request_t;

  // Snoop data beat steered by the snoop engine
  typedef struct packed {
    snoop_sink_e sink;
    tracker_id_t tracker;
    wb_id_t      wb_id;
    logic        beat;
    beat_t       data;
  } snoop_data_t;

  // ---------------------------------------------------------------------
  // Data array controller
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    DestResponse   = 2'd0,  // response queue toward an agent
    DestLineBuffer = 2'd1,
    DestWriteback  = 2'd2,
    DestScrub      = 2'd3   // corrected and written back, no other sink
  } data_dest_e;

  // Bits an injection inverts in one word of a line write's array copy
  typedef struct packed {
    logic [DataCodeW-1:0] mask;
    logic [1:0]           word;
    logic                 beat;
  } data_flip_t;

  // Header of the RDAT beats that a read or write produces
  typedef struct packed {
    agent_id_t   agent;
    txn_id_t     txn_id;
    handle_t     handle;
    priv_state_e state;
    logic        stash;
    logic        single;          // one beat marked last, an atomic's old value
    logic        protocol_error;  // the beats carry ErrProtocol
  } rdat_header_t;

  typedef struct packed {
    set_t         set;
    way_t         way;
    data_dest_e   dest;
    tracker_id_t  tracker;
    wb_id_t       wb_id;
    rdat_header_t header;
  } data_read_t;

  typedef struct packed {
    logic         valid;           // run the atomic on the line before writing it
    logic         protocol_error;  // write data timed out: answer ErrProtocol, write nothing
    atomic_op_e   op;
    atomic_size_e size;
    logic [5:0]   offset;          // request addr[5:0]
  } atomic_cmd_t;

  // Line write from a tracker's line buffer; respond also queues the same
  // beats for the requester
  typedef struct packed {
    set_t         set;
    way_t         way;
    tracker_id_t  tracker;
    logic         write;
    logic         respond;
    rdat_header_t header;
    line_t        data;
    logic         error;        // the response carries ErrData
    logic         blank;        // respond with zero data, the line buffer is not read
    atomic_cmd_t  atomic;
  } data_write_t;

  typedef struct packed {
    tracker_id_t tracker;
    logic        beat;
    beat_t       data;
    logic        error;
  } linebuf_write_t;

  typedef struct packed {
    wb_id_t wb_id;
    logic   beat;
    beat_t  data;
  } wb_data_t;

  // ---------------------------------------------------------------------
  // Writeback buffer and AXI master
  // ---------------------------------------------------------------------

  typedef struct packed {
    tracker_id_t tracker;
    line_addr_t  line_addr;
  } mem_read_t;

  typedef struct packed {
    tracker_id_t tracker;
    logic        error;
  } mem_read_done_t;

  typedef struct packed {
    wb_id_t      wb_id;
    line_addr_t  line_addr;
    logic        notify;       // tell the tracker when B arrives
    tracker_id_t tracker;
  } wb_alloc_t;

  typedef struct packed {
    wb_id_t      wb_id;
    line_addr_t  line_addr;
    logic        notify;
    tracker_id_t tracker;
    logic        error;
  } wb_done_t;

  // ---------------------------------------------------------------------
  // Stash unit
  // ---------------------------------------------------------------------

  // Line a WriteStash tracker offers to its target, held by the tracker
  // until the offer is over
  typedef struct packed {
    core_id_t   target;
    line_addr_t line_addr;
    set_t       set;
    way_t       way;
  } stash_offer_t;

  // ---------------------------------------------------------------------
  // Tracker entry
  // ---------------------------------------------------------------------

  // Request a tracker keeps for its life
  typedef struct packed {
    logic         maint;
    maint_req_t   maint_req;
    logic         illegal;      // wrong core ID or a bad atomic, refused at lookup
    opcode_e      opcode;
    line_addr_t   line_addr;
    agent_id_t    agent;
    class_id_t    cls;
    txn_id_t      txn_id;
    atomic_op_e   atomic_op;
    atomic_size_e atomic_size;
    logic [5:0]   offset;
    core_id_t     target;
    set_t         set;
    way_t         way;
  } tracker_request_t;

  // What the lookup pass decided for the flow
  typedef struct packed {
    logic        keep_way;
    logic        hit;
    logic        miss;
    logic        fill;
    logic        hit_snoop;
    snp_kind_e   snoop_kind;
    core_vec_t   snoop_mask;
    logic        want_wdat;
    logic        send_comp;
    logic        expect_ack;
    logic        stash;
    logic        atomic;
    logic        clean;
    resp_err_e   err;
    priv_state_e grant;
    logic        victim_valid;
    line_addr_t  victim_line;
    core_vec_t   victim_holders;
    logic        victim_dirty;
    logic        victim_wb;
  } tracker_decision_t;

  // Progress of a flow: what has been sent and what has come back. Every
  // flag is cleared when the flow starts.
  typedef struct packed {
    logic response_queued;
    logic data_queued;
    logic snoop_sent;
    logic snoop_done;
    logic snoop_dirty;
    logic complete_needed;
    logic mem_sent;
    logic mem_done;
    logic mem_error;
    logic read_sent;
    logic read_accepted;
    logic write_sent;
    logic write_done;
    logic dbid_sent;
    logic rsp_sent;
    logic commit_sent;
    logic complete_sent;
    logic complete_done;
    logic ack_done;
    logic message_taken;  // the agent took the DBIDResp, or the grant its CompAck answers
    logic timed_out;
    logic protocol;
    logic recorded;
    logic invalidated;
    logic retire_sent;
    logic wb_requested;
    logic wb_taken;
    logic wb_done;
    logic wb_error;
    logic settled;
  } tracker_flags_t;

endpackage
