// global field table of wrc_regs; include inside a module body

localparam REG_W = 32;
localparam REG_WORD_W = 6;
localparam WB_UNITS = 4;

// global fields, in packed order
localparam GF_SCRATCH = 0;
localparam GF_WB_ENABLE = 1;
localparam GF_PRE_WORDS = 2;
localparam GF_DC_FREEZE = 3;
localparam GF_AGC_FREEZE = 4;
localparam GF_AL_SKIP = 5;
localparam GF_PRIMARY_MARK = 6;
localparam GF_ALTERNATE_MARK = 7;
localparam GF_PRIMARY_THRESHOLD = 8;
localparam GF_ALTERNATE_THRESHOLD = 9;
localparam GF_SEARCH_WINDOW = 10;
localparam GF_CODEWORD_LENGTH = 11;
localparam GF_ZPS_SKIP = 12;
localparam GF_FIT_EN = 13;
localparam GF_FREQ_CLAMP = 14;
localparam GF_TRK_EN = 15;
localparam GF_ACQ_BITS = 16;
localparam GF_ACQ_GEAR = 17;
localparam GF_ACQ_COMP = 18;
localparam GF_TRK_GEAR = 19;
localparam GF_NS_FREEZE = 20;
localparam GF_NS_VAR_SHIFT = 21;
localparam GF_TA_EN = 22;
localparam GF_TA_THRESHOLD = 23;
localparam GF_TA_HANGOVER = 24;
localparam GF_EQ_ADAPT_TAPS = 25;
localparam GF_EQ_ADAPT_TARGET = 26;
localparam GF_EQ_FREEZE = 27;
localparam GF_NS_SNR_MARGIN = 28;
localparam GLOBAL_FIELDS = 29;

function [REG_WORD_W-1:0] global_field_word;
  input integer field;
  // word offsets fit in six bits
  /* verilator lint_off UNUSEDSIGNAL */
  integer offset;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    case (field)
      GF_SCRATCH: offset = 1;
      GF_WB_ENABLE: offset = 2;
      GF_PRE_WORDS: offset = 8;
      GF_DC_FREEZE: offset = 8;
      GF_AGC_FREEZE: offset = 8;
      GF_AL_SKIP: offset = 9;
      GF_PRIMARY_MARK: offset = 16;
      GF_ALTERNATE_MARK: offset = 17;
      GF_PRIMARY_THRESHOLD: offset = 18;
      GF_ALTERNATE_THRESHOLD: offset = 18;
      GF_SEARCH_WINDOW: offset = 19;
      GF_CODEWORD_LENGTH: offset = 20;
      GF_ZPS_SKIP: offset = 12;
      GF_FIT_EN: offset = 12;
      GF_FREQ_CLAMP: offset = 24;
      GF_TRK_EN: offset = 12;
      GF_ACQ_BITS: offset = 13;
      GF_ACQ_GEAR: offset = 13;
      GF_ACQ_COMP: offset = 13;
      GF_NS_FREEZE: offset = 32;
      GF_NS_VAR_SHIFT: offset = 32;
      GF_TA_EN: offset = 33;
      GF_TA_THRESHOLD: offset = 33;
      GF_TA_HANGOVER: offset = 33;
      GF_EQ_ADAPT_TAPS: offset = 28;
      GF_EQ_ADAPT_TARGET: offset = 28;
      GF_EQ_FREEZE: offset = 28;
      GF_NS_SNR_MARGIN: offset = 32;
      default: offset = 14;
    endcase
    global_field_word = offset[REG_WORD_W-1:0];
  end
endfunction

function integer global_field_pos;
  input integer field;
  begin
    case (field)
      GF_DC_FREEZE: global_field_pos = 8;
      GF_AGC_FREEZE: global_field_pos = 9;
      GF_ALTERNATE_THRESHOLD: global_field_pos = 8;
      GF_FIT_EN: global_field_pos = 4;
      GF_EQ_ADAPT_TARGET: global_field_pos = 1;
      GF_EQ_FREEZE: global_field_pos = 2;
      GF_TRK_EN: global_field_pos = 6;
      GF_ACQ_GEAR: global_field_pos = 8;
      GF_ACQ_COMP: global_field_pos = 16;
      GF_NS_VAR_SHIFT: global_field_pos = 16;
      GF_TA_THRESHOLD: global_field_pos = 4;
      GF_TA_HANGOVER: global_field_pos = 16;
      GF_NS_SNR_MARGIN: global_field_pos = 24;
      default: global_field_pos = 0;
    endcase
  end
endfunction

function integer global_field_width;
  input integer field;
  begin
    case (field)
      GF_SCRATCH: global_field_width = 32;
      GF_WB_ENABLE: global_field_width = WB_UNITS;
      GF_PRE_WORDS: global_field_width = 8;
      GF_DC_FREEZE: global_field_width = 1;
      GF_AGC_FREEZE: global_field_width = 1;
      GF_AL_SKIP: global_field_width = 8;
      GF_PRIMARY_MARK: global_field_width = 32;
      GF_ALTERNATE_MARK: global_field_width = 32;
      GF_PRIMARY_THRESHOLD: global_field_width = 6;
      GF_ALTERNATE_THRESHOLD: global_field_width = 6;
      GF_SEARCH_WINDOW: global_field_width = 12;
      GF_CODEWORD_LENGTH: global_field_width = 16;
      GF_ZPS_SKIP: global_field_width = 2;
      GF_FIT_EN: global_field_width = 1;
      GF_FREQ_CLAMP: global_field_width = 16;
      GF_TRK_EN: global_field_width = 1;
      GF_ACQ_BITS: global_field_width = 8;
      GF_ACQ_GEAR: global_field_width = 5;
      GF_ACQ_COMP: global_field_width = 3;
      GF_NS_FREEZE: global_field_width = 1;
      GF_NS_VAR_SHIFT: global_field_width = 4;
      GF_TA_EN: global_field_width = 1;
      GF_TA_THRESHOLD: global_field_width = 9;
      GF_TA_HANGOVER: global_field_width = 10;
      GF_EQ_ADAPT_TAPS: global_field_width = 1;
      GF_EQ_ADAPT_TARGET: global_field_width = 1;
      GF_EQ_FREEZE: global_field_width = 1;
      GF_NS_SNR_MARGIN: global_field_width = 4;
      default: global_field_width = 12;
    endcase
  end
endfunction

function [REG_W-1:0] global_field_reset;
  input integer field;
  begin
    case (field)
      GF_PRE_WORDS: global_field_reset = 20;
      GF_AL_SKIP: global_field_reset = 64;
      GF_PRIMARY_MARK: global_field_reset = 32'hA3C5_9E0F;
      GF_ALTERNATE_MARK: global_field_reset = 32'h4D2B_F1C6;
      GF_PRIMARY_THRESHOLD: global_field_reset = 3;
      GF_ALTERNATE_THRESHOLD: global_field_reset = 3;
      GF_SEARCH_WINDOW: global_field_reset = 160;
      GF_CODEWORD_LENGTH: global_field_reset = 36864;
      GF_ZPS_SKIP: global_field_reset = 1;
      GF_FIT_EN: global_field_reset = 1;
      GF_FREQ_CLAMP: global_field_reset = 3146;
      GF_TRK_EN: global_field_reset = 1;
      GF_ACQ_BITS: global_field_reset = 94;
      GF_ACQ_GEAR: global_field_reset = 4;
      GF_TRK_GEAR: global_field_reset = 512;
      GF_NS_VAR_SHIFT: global_field_reset = 8;
      GF_TA_THRESHOLD: global_field_reset = 448;
      GF_TA_HANGOVER: global_field_reset = 64;
      GF_NS_SNR_MARGIN: global_field_reset = 4;
      default: global_field_reset = 0;
    endcase
  end
endfunction

function integer global_field_lsb;
  input integer field;
  integer index;
  begin
    global_field_lsb = 0;
    for (index = 0; index < field; index = index + 1)
    global_field_lsb = global_field_lsb + global_field_width(index);
  end
endfunction

localparam GLOBAL_BITS = global_field_lsb(GLOBAL_FIELDS);
