// zone bank field table of wrc_regs; include inside a module body

localparam REG_W = 32;
localparam REG_WORD_W = 6;
localparam ZONE_GEN_W = 8;
localparam WB_UNITS = 4;
localparam WB_FE = 0;
localparam WB_TR = 1;
localparam WB_EQ = 2;
localparam WB_NS = 3;

// zone bank fields, in packed order; the written-back fields of one unit are
// consecutive so that a record is one slice of the bank
localparam ZF_VGA_INIT = 0;
localparam ZF_OFFSET_INIT = 1;
localparam ZF_DC_FINE = 2;
localparam ZF_FREQ_INIT = 3;
localparam ZF_FREQ_LEARNED = 4;
localparam ZF_TAPS = 5;
localparam ZF_G1 = ZF_TAPS + 16;
localparam ZF_G2 = ZF_G1 + 1;
localparam ZF_NP_P1 = ZF_G2 + 1;
localparam ZF_NP_P2 = ZF_NP_P1 + 8;
localparam ZF_NP_VAR = ZF_NP_P2 + 8;
localparam ZF_ASYM = ZF_NP_VAR + 8;
localparam ZF_AGC_REF = ZF_ASYM + 1;
localparam ZF_DC_PRE_SHIFT = ZF_AGC_REF + 1;
localparam ZF_DC_DD_SHIFT = ZF_DC_PRE_SHIFT + 1;
localparam ZF_AGC_PRE_SHIFT = ZF_DC_DD_SHIFT + 1;
localparam ZF_AGC_DD_SHIFT = ZF_AGC_PRE_SHIFT + 1;
localparam ZF_ACQ_KP1 = ZF_AGC_DD_SHIFT + 1;
localparam ZF_ACQ_KP2 = ZF_ACQ_KP1 + 1;
localparam ZF_ACQ_KI1 = ZF_ACQ_KP2 + 1;
localparam ZF_ACQ_KI2 = ZF_ACQ_KI1 + 1;
localparam ZF_TRK_KP1 = ZF_ACQ_KI2 + 1;
localparam ZF_TRK_KP2 = ZF_TRK_KP1 + 1;
localparam ZF_TRK_KI1 = ZF_TRK_KP2 + 1;
localparam ZF_TRK_KI2 = ZF_TRK_KI1 + 1;
localparam ZF_FREQ_PROG = ZF_TRK_KI2 + 1;
localparam ZF_EQ_TAP_SHIFT = ZF_FREQ_PROG + 1;
localparam ZF_EQ_TARGET_SHIFT = ZF_EQ_TAP_SHIFT + 1;
localparam ZF_NS_FINE_STEP = ZF_EQ_TARGET_SHIFT + 1;
localparam ZF_NS_COARSE_STEP = ZF_NS_FINE_STEP + 1;
localparam ZF_NS_COARSE_RECORDS = ZF_NS_COARSE_STEP + 1;
localparam ZONE_FIELDS = ZF_NS_COARSE_RECORDS + 1;

// first field and field count of each unit's write-back record
function integer wb_first;
  input integer unit;
  begin
    case (unit)
      WB_FE: wb_first = ZF_VGA_INIT;
      WB_TR: wb_first = ZF_FREQ_INIT;
      WB_EQ: wb_first = ZF_TAPS;
      default: wb_first = ZF_NP_P1;
    endcase
  end
endfunction

function integer wb_fields;
  input integer unit;
  begin
    case (unit)
      WB_FE: wb_fields = 3;
      WB_TR: wb_fields = 2;
      WB_EQ: wb_fields = 18;
      default: wb_fields = 24;
    endcase
  end
endfunction

// word offset of a field inside a zone bank
function [REG_WORD_W-1:0] zone_field_word;
  input integer field;
  // word offsets fit in six bits
  /* verilator lint_off UNUSEDSIGNAL */
  integer offset;
  /* verilator lint_on UNUSEDSIGNAL */
  begin
    if (field >= ZF_TAPS && field < ZF_G1) offset = 16 + field - ZF_TAPS;
    else if (field >= ZF_NP_P1 && field < ZF_NP_P2) offset = 40 + field - ZF_NP_P1;
    else if (field >= ZF_NP_P2 && field < ZF_NP_VAR) offset = 40 + field - ZF_NP_P2;
    else if (field >= ZF_NP_VAR && field < ZF_ASYM) offset = 48 + (field - ZF_NP_VAR) / 4;
    else
      case (field)
        ZF_VGA_INIT: offset = 0;
        ZF_OFFSET_INIT: offset = 1;
        ZF_DC_FINE: offset = 2;
        ZF_ASYM: offset = 3;
        ZF_AGC_REF: offset = 4;
        ZF_FREQ_INIT: offset = 8;
        ZF_FREQ_LEARNED: offset = 8;
        ZF_FREQ_PROG: offset = 12;
        ZF_EQ_TAP_SHIFT: offset = 33;
        ZF_EQ_TARGET_SHIFT: offset = 33;
        ZF_ACQ_KP1: offset = 9;
        ZF_ACQ_KP2: offset = 9;
        ZF_ACQ_KI1: offset = 9;
        ZF_ACQ_KI2: offset = 9;
        ZF_TRK_KP1: offset = 10;
        ZF_TRK_KP2: offset = 10;
        ZF_TRK_KI1: offset = 11;
        ZF_TRK_KI2: offset = 11;
        ZF_G1: offset = 32;
        ZF_G2: offset = 32;
        ZF_NS_FINE_STEP: offset = 50;
        ZF_NS_COARSE_STEP: offset = 50;
        ZF_NS_COARSE_RECORDS: offset = 50;
        default: offset = 5;
      endcase
    zone_field_word = offset[REG_WORD_W-1:0];
  end
endfunction

// bit position of a field inside its word
function integer zone_field_pos;
  input integer field;
  begin
    if (field >= ZF_NP_P2 && field < ZF_NP_VAR) zone_field_pos = 16;
    else if (field >= ZF_NP_VAR && field < ZF_ASYM) zone_field_pos = 8 * ((field - ZF_NP_VAR) % 4);
    else
      case (field)
        ZF_G2: zone_field_pos = 8;
        ZF_FREQ_LEARNED: zone_field_pos = 16;
        ZF_EQ_TARGET_SHIFT: zone_field_pos = 8;
        ZF_DC_DD_SHIFT: zone_field_pos = 8;
        ZF_AGC_PRE_SHIFT: zone_field_pos = 16;
        ZF_AGC_DD_SHIFT: zone_field_pos = 24;
        ZF_ACQ_KP2: zone_field_pos = 8;
        ZF_ACQ_KI1: zone_field_pos = 16;
        ZF_ACQ_KI2: zone_field_pos = 24;
        ZF_TRK_KP2: zone_field_pos = 16;
        ZF_TRK_KI2: zone_field_pos = 16;
        ZF_NS_COARSE_STEP: zone_field_pos = 8;
        ZF_NS_COARSE_RECORDS: zone_field_pos = 16;
        default: zone_field_pos = 0;
      endcase
  end
endfunction

function integer zone_field_width;
  input integer field;
  begin
    if (field >= ZF_TAPS && field < ZF_G1) zone_field_width = 12;
    else if (field >= ZF_NP_P1 && field < ZF_NP_VAR) zone_field_width = 10;
    else if (field >= ZF_NP_VAR && field < ZF_ASYM) zone_field_width = 7;
    else
      case (field)
        ZF_VGA_INIT: zone_field_width = 7;
        ZF_OFFSET_INIT: zone_field_width = 7;
        ZF_DC_FINE: zone_field_width = 16;
        ZF_FREQ_INIT: zone_field_width = 16;
        ZF_FREQ_LEARNED: zone_field_width = 1;
        ZF_FREQ_PROG: zone_field_width = 16;
        ZF_G1: zone_field_width = 8;
        ZF_G2: zone_field_width = 8;
        ZF_ASYM: zone_field_width = 8;
        ZF_AGC_REF: zone_field_width = 16;
        ZF_TRK_KP1: zone_field_width = 9;
        ZF_TRK_KP2: zone_field_width = 9;
        ZF_TRK_KI1: zone_field_width = 9;
        ZF_TRK_KI2: zone_field_width = 9;
        ZF_NS_FINE_STEP: zone_field_width = 3;
        ZF_NS_COARSE_STEP: zone_field_width = 3;
        ZF_NS_COARSE_RECORDS: zone_field_width = 8;
        default: zone_field_width = 5;
      endcase
  end
endfunction

function [REG_W-1:0] zone_field_reset;
  input integer field;
  begin
    if (field == ZF_TAPS + 8) zone_field_reset = 1024;
    else if (field >= ZF_NP_VAR && field < ZF_ASYM) zone_field_reset = 56;
    else
      case (field)
        ZF_VGA_INIT: zone_field_reset = 64;
        ZF_G1: zone_field_reset = 64;
        ZF_AGC_REF: zone_field_reset = 16384;
        ZF_DC_PRE_SHIFT: zone_field_reset = 6;
        ZF_DC_DD_SHIFT: zone_field_reset = 9;
        ZF_AGC_PRE_SHIFT: zone_field_reset = 14;
        ZF_AGC_DD_SHIFT: zone_field_reset = 10;
        ZF_ACQ_KP1: zone_field_reset = 6;
        ZF_ACQ_KP2: zone_field_reset = 7;
        ZF_TRK_KP1: zone_field_reset = 15 * 32 + 13;
        ZF_TRK_KP2: zone_field_reset = 10 * 32 + 13;
        ZF_TRK_KI1: zone_field_reset = 10 * 32 + 18;
        ZF_TRK_KI2: zone_field_reset = 10 * 32 + 20;
        ZF_EQ_TAP_SHIFT: zone_field_reset = 14;
        ZF_EQ_TARGET_SHIFT: zone_field_reset = 13;
        ZF_NS_FINE_STEP: zone_field_reset = 2;
        ZF_NS_COARSE_STEP: zone_field_reset = 4;
        ZF_NS_COARSE_RECORDS: zone_field_reset = 11;
        default: zone_field_reset = 0;
      endcase
  end
endfunction

function integer zone_field_lsb;
  input integer field;
  integer index;
  begin
    zone_field_lsb = 0;
    for (index = 0; index < field; index = index + 1)
    zone_field_lsb = zone_field_lsb + zone_field_width(index);
  end
endfunction

localparam ZONE_BITS = zone_field_lsb(ZONE_FIELDS);

// record slices: bank position and offset in the concatenated records
function integer wb_lsb;
  input integer unit;
  begin
    wb_lsb = zone_field_lsb(wb_first(unit));
  end
endfunction

function integer wb_width;
  input integer unit;
  begin
    wb_width = zone_field_lsb(wb_first(unit) + wb_fields(unit)) - wb_lsb(unit);
  end
endfunction

function integer wb_offset;
  input integer unit;
  integer index;
  begin
    wb_offset = 0;
    for (index = 0; index < unit; index = index + 1) wb_offset = wb_offset + wb_width(index);
  end
endfunction

localparam WB_ALL_W = wb_offset(WB_UNITS);

