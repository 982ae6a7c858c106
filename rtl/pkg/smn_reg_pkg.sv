// APB register map of the monitor

package smn_reg_pkg;

  import smn_pkg::*;

  typedef logic [ApbAddrW-1:0] reg_addr_t;

  // Identification and status
  localparam reg_addr_t RegId            = 16'h0000;
  localparam reg_addr_t RegStatus        = 16'h0004;
  localparam logic [31:0] IdValue        = 32'h534D_4E01;

  // Per slice, 16 words each
  localparam reg_addr_t RegSliceMode     = 16'h0100;
  localparam reg_addr_t RegLfsrSeed      = 16'h0140;

  // Per class, 16 words each
  localparam reg_addr_t RegWayMask       = 16'h0200;
  localparam reg_addr_t RegQuota         = 16'h0240;
  localparam reg_addr_t RegRandThresh    = 16'h0280;
  localparam reg_addr_t RegXcoreThresh   = 16'h02C0;
  localparam reg_addr_t RegRandCount     = 16'h0300;
  localparam reg_addr_t RegXcoreCount    = 16'h0340;

  // Counter save and restore, window
  localparam reg_addr_t RegSwapSelect    = 16'h0380;
  localparam reg_addr_t RegSwapData      = 16'h0384;
  localparam reg_addr_t RegWindowLength  = 16'h0390;
  localparam reg_addr_t RegWindowSeq     = 16'h0394;
  localparam reg_addr_t RegIoIrqCore     = 16'h0398;

  // Per agent, 17 words each
  localparam reg_addr_t RegCausedCount   = 16'h0400;
  localparam reg_addr_t RegReceivedCount = 16'h0480;

  // Slice controls shared by all slices
  localparam reg_addr_t RegTrackerLimit  = 16'h0500;
  localparam reg_addr_t RegTimeout       = 16'h0504;
  localparam reg_addr_t RegScrubCtrl     = 16'h0508;

  // Flush engine
  localparam reg_addr_t RegFlushCtrl     = 16'h0520;
  localparam reg_addr_t RegFlushWay      = 16'h0524;
  localparam reg_addr_t RegFlushStartLo  = 16'h0528;
  localparam reg_addr_t RegFlushStartHi  = 16'h052C;
  localparam reg_addr_t RegFlushEndLo    = 16'h0530;
  localparam reg_addr_t RegFlushEndHi    = 16'h0534;
  localparam reg_addr_t RegFlushStatus   = 16'h0538;

  // Errors
  localparam reg_addr_t RegErrStatus     = 16'h0600;
  localparam reg_addr_t RegErrInfo       = 16'h0604;
  localparam reg_addr_t RegErrAddrLo     = 16'h0608;
  localparam reg_addr_t RegErrAddrHi     = 16'h060C;
  localparam reg_addr_t RegTagCorrCount  = 16'h0610;
  localparam reg_addr_t RegDataCorrCount = 16'h0614;
  localparam reg_addr_t RegErrDropCount  = 16'h0618;
  localparam reg_addr_t RegErrInject     = 16'h0620;

  // Interrupts
  localparam reg_addr_t RegIrqStatus     = 16'h0700;
  localparam reg_addr_t RegIrqEnable     = 16'h0704;
  localparam reg_addr_t RegRandAlarm     = 16'h0708;
  localparam reg_addr_t RegXcoreAlarm    = 16'h070C;

  // RegErrInject fields
  typedef struct packed {
    logic [12:0]  unused_high;
    logic         beat;
    logic [1:0]   word;
    logic         unused_15;
    logic [InjectBitW-1:0] bit_index;
    logic         unused_7;
    logic [2:0]   kind;
    slice_id_t    slice;
  } err_inject_reg_t;

  // Slice mode fields
  localparam int unsigned SliceModeSecureBit = 0;
  localparam int unsigned SliceModeMasksBit = 1;

  // Reset values
  localparam logic [Ways-1:0] WayMaskReset = '1;
  localparam logic [QuotaW-1:0] QuotaReset = 5'd16;
  localparam logic [15:0] LfsrSeedReset = 16'hACE1;
  localparam logic [TrackerIdW-1:0] TrackerLimitReset = 6'd16;
  localparam logic [15:0] TimeoutReset = 16'd4096;
  localparam logic [31:0] WindowLengthReset = 32'hFFFF_FFFF;

  // Count, window and interrupt registers as the count pipeline sees them
  typedef enum logic [3:0] {
    CountRegNone,
    CountRegRandThresh,
    CountRegXcoreThresh,
    CountRegRandCount,
    CountRegXcoreCount,
    CountRegSwapSelect,
    CountRegSwapData,
    CountRegWindowLength,
    CountRegIoIrqCore,
    CountRegCaused,
    CountRegReceived,
    CountRegIrqStatus,
    CountRegRandAlarm,
    CountRegXcoreAlarm
  } count_reg_e;

  // Flush registers as the flush engine sees them
  typedef enum logic [2:0] {
    FlushRegNone,
    FlushRegCtrl,
    FlushRegWay,
    FlushRegStartLo,
    FlushRegStartHi,
    FlushRegEndLo,
    FlushRegEndHi,
    FlushRegStatus
  } flush_reg_e;

  // Cycles from the end of an APB write to the first pass whose victim
  // choice sees it
  localparam int unsigned ConfigDelay = 4;

endpackage
