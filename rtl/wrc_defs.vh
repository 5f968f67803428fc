// shared widths and in-band field positions; include inside a module body

// every module includes the whole set and uses only some of it
/* verilator lint_off UNUSEDPARAM */

// sample path
localparam WRC_LANES      = 4;
localparam WRC_LANE_W     = 2;
localparam WRC_TR_LANES   = 5;
localparam WRC_COUNT_W    = 3;
localparam WRC_ADC_W      = 6;
localparam WRC_FE_W       = 8;
localparam WRC_TR_W       = 8;
localparam WRC_EQ_W       = 8;
localparam WRC_LLR_W      = 6;
localparam WRC_PRIOR_W    = 6;
localparam WRC_VGA_W      = 7;
localparam WRC_OFFSET_W   = 7;

// equalized sample code for an erased position
localparam [WRC_EQ_W-1:0] WRC_ERASED = 8'h80;
localparam WRC_EQ_MAX     = 127;

// sector format
localparam WRC_TAG_W      = 8;
localparam WRC_ZONE_W     = 2;
localparam WRC_ZONES      = 4;
localparam WRC_SEQ_W      = 3;
localparam WRC_MARK_W     = 32;
localparam WRC_CW_LEN_W   = 16;
localparam WRC_CW_MAX     = 36864;
localparam WRC_CW_MIN     = 512;
localparam WRC_HEAD_BITS  = 32;
localparam WRC_TAIL_BITS  = 64;
localparam WRC_WIN_BITS   = 512;
localparam WRC_WARM_BITS  = 64;

// take of a sample buffer slot, carried with the sector's line packet
localparam WRC_SLOT_W       = 2;
localparam WRC_TAKE_COUNT_W = 4;
localparam WRC_TAKE_SLOT_LSB  = 0;
localparam WRC_TAKE_COUNT_LSB = WRC_SLOT_W;
localparam WRC_TAKE_W       = WRC_SLOT_W + WRC_TAKE_COUNT_W;

// in-band sideband word, one per stream word
localparam WRC_SB_SOS       = 0;
localparam WRC_SB_EOS       = 1;
localparam WRC_SB_HEAD      = 2;
localparam WRC_SB_CWS       = 3;
localparam WRC_SB_CWE       = 4;
localparam WRC_SB_TAIL      = 5;
localparam WRC_SB_ABORT     = 6;
localparam WRC_SB_LAST_LSB  = 7;
localparam WRC_SB_SEQ_LSB   = 9;
localparam WRC_SB_ZONE_LSB  = 12;
localparam WRC_SB_TAG_LSB   = 14;
localparam WRC_SB_W         = 22;

// AXI4-Stream beats
localparam WRC_TDATA_W        = 32;
localparam WRC_TKEEP_W        = 4;
localparam WRC_TUSER_W        = 16;
localparam WRC_TUSER_TAG_LSB  = 0;
localparam WRC_TUSER_ERASE_LSB = 8;
localparam WRC_TUSER_ABORT    = 12;
localparam WRC_TUSER_OVERFLOW = 13;
localparam WRC_TUSER_LENERR   = 14;

// APB
localparam WRC_APB_ADDR_W = 12;
localparam WRC_APB_DATA_W = 32;

// sector descriptor, valid on the SOS word of the eq_ and fr_ streams
localparam WRC_DESC_G1_LSB    = 0;
localparam WRC_DESC_G2_LSB    = 8;
localparam WRC_DESC_CWLEN_LSB = 16;
localparam WRC_DESC_STATE_LSB = 32;
localparam WRC_DESC_W         = 36;
localparam WRC_TARGET_W       = 8;
localparam WRC_STATE_W        = 4;
/* verilator lint_on UNUSEDPARAM */
