module wrc_regs_zones (
    input wire clk,
    input wire rst_n,

    // sector start from the front end
    input wire       sos_pulse,
    input wire [1:0] sos_zone,
    input wire [2:0] sos_seq,

    // sector results from the framer
    input wire       res_valid,
    input wire [2:0] res_seq,
    input wire [1:0] res_code,

    // controls
    input  wire [ 3:0] wb_enable,
    input  wire [ 3:0] update_request,
    output wire [ 3:0] update_pending,
    output wire [31:0] zone_gen,

    // staging writes, applied at the end of the cycle; bits that hold no
    // field are dropped
    input wire        stage_write,
    input wire [ 1:0] stage_zone,
    input wire [ 5:0] stage_word,
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] stage_wdata,
    input wire [31:0] stage_wmask,
    /* verilator lint_on UNUSEDSIGNAL */

    // bank reads
    input  wire        read_live,
    input  wire [ 1:0] read_zone,
    input  wire [ 5:0] read_word,
    output reg  [31:0] read_data,
    output wire        read_defined,

    // write-back records
    input wire         wb_fe_valid,
    input wire [  2:0] wb_fe_seq,
    input wire [  6:0] wb_fe_vga,
    input wire [  6:0] wb_fe_offset,
    input wire [ 15:0] wb_fe_dc_fine,
    input wire         wb_tr_valid,
    input wire [  2:0] wb_tr_seq,
    input wire [ 15:0] wb_tr_freq,
    input wire         wb_eq_valid,
    input wire [  2:0] wb_eq_seq,
    input wire [191:0] wb_eq_taps,
    input wire [  7:0] wb_eq_g1,
    input wire [  7:0] wb_eq_g2,
    input wire         wb_ns_valid,
    input wire [  2:0] wb_ns_seq,
    input wire [ 79:0] wb_ns_p1,
    input wire [ 79:0] wb_ns_p2,
    input wire [ 55:0] wb_ns_var,
    input wire         wb_ns_reused,

    // live banks, four zones side by side
    output wire [ 27:0] zone_vga_init,
    output wire [ 27:0] zone_offset_init,
    output wire [ 63:0] zone_dc_fine,
    output wire [ 63:0] zone_freq_init,
    output wire [  3:0] zone_freq_learned,
    output wire [ 63:0] zone_freq_prog,
    output wire [767:0] zone_taps,
    output wire [ 31:0] zone_g1,
    output wire [ 31:0] zone_g2,
    output wire [319:0] zone_np_p1,
    output wire [319:0] zone_np_p2,
    output wire [223:0] zone_np_var,
    output wire [ 31:0] zone_asym,
    output wire [ 63:0] zone_agc_ref,
    output wire [ 19:0] zone_dc_pre_shift,
    output wire [ 19:0] zone_dc_dd_shift,
    output wire [ 19:0] zone_agc_pre_shift,
    output wire [ 19:0] zone_agc_dd_shift,
    output wire [ 19:0] zone_acq_kp1,
    output wire [ 19:0] zone_acq_kp2,
    output wire [ 19:0] zone_acq_ki1,
    output wire [ 19:0] zone_acq_ki2,
    output wire [ 35:0] zone_trk_kp1,
    output wire [ 35:0] zone_trk_kp2,
    output wire [ 35:0] zone_trk_ki1,
    output wire [ 35:0] zone_trk_ki2,
    output wire [ 19:0] zone_eq_tap_shift,
    output wire [ 19:0] zone_eq_target_shift,
    output wire [ 11:0] zone_ns_fine_step,
    output wire [ 11:0] zone_ns_coarse_step,

    // noise gear and epoch
    output wire [ 3:0] zone_ns_coarse,
    output wire [11:0] zone_ns_epoch,
    output wire [31:0] ns_records,

    output reg evt_wb_overrun,
    output reg evt_seq_overrun
);

  `include "wrc_regs_zone_fields.vh"

  localparam ZONES = 4;
  localparam SEQS = 8;
  localparam SEQ_W = 3;
  localparam ZONE_W = 2;
  localparam [1:0] RES_HIT = 2'd0;
  localparam NS_RECORDS_W = 8;
  localparam NS_EPOCH_W = 3;

  // NP_PRED0 to NP_VAR1
  localparam [REG_WORD_W-1:0] WORD_NP_FIRST = 6'd40;
  localparam [REG_WORD_W-1:0] WORD_NP_LAST = 6'd49;

  wire [WB_UNITS-1:0] wb_valid = {wb_ns_valid, wb_eq_valid, wb_tr_valid, wb_fe_valid};
  wire [WB_UNITS*SEQ_W-1:0] wb_seq = {wb_ns_seq, wb_eq_seq, wb_tr_seq, wb_fe_seq};
  wire [WB_ALL_W-1:0] wb_data = {
    wb_ns_var,
    wb_ns_p2,
    wb_ns_p1,
    wb_eq_g2,
    wb_eq_g1,
    wb_eq_taps,
    1'b1,
    wb_tr_freq,
    wb_fe_dc_fine,
    wb_fe_offset,
    wb_fe_vga
  };

  function [ZONE_BITS-1:0] zone_reset_vector;
    input integer fields;
    integer field;
    integer bit_index;
    reg [REG_W-1:0] value;
    begin
      zone_reset_vector = {ZONE_BITS{1'b0}};
      for (field = 0; field < fields; field = field + 1) begin
        value = zone_field_reset(field);
        for (bit_index = 0; bit_index < zone_field_width(field); bit_index = bit_index + 1)
        zone_reset_vector[zone_field_lsb(field)+bit_index] = value[bit_index];
      end
    end
  endfunction

  function [63:0] defined_words;
    input integer fields;
    integer field;
    begin
      defined_words = 64'd0;
      for (field = 0; field < fields; field = field + 1)
      defined_words[zone_field_word(field)] = 1'b1;
    end
  endfunction

  localparam [ZONE_BITS-1:0] ZONE_RESET = zone_reset_vector(ZONE_FIELDS);
  localparam [63:0] ZONE_WORDS = defined_words(ZONE_FIELDS);

  reg [ZONE_BITS-1:0] staging_reg[0:ZONES-1];
  reg [ZONE_BITS-1:0] live_reg[0:ZONES-1];
  wire [ZONE_BITS-1:0] staging_next[0:ZONES-1];
  wire [ZONE_BITS-1:0] live_next[0:ZONES-1];
  reg [ZONES-1:0] pending_reg;
  reg [ZONE_GEN_W-1:0] gen_reg[0:ZONES-1];
  wire [ZONES-1:0] copy;

  // sector table, indexed by seq
  reg [ZONE_W-1:0] seq_zone_reg[0:SEQS-1];
  reg [ZONE_GEN_W-1:0] seq_gen_reg[0:SEQS-1];
  reg [1:0] seq_code_reg[0:SEQS-1];
  reg [SEQS-1:0] seq_active_reg;
  reg [SEQS-1:0] seq_done_reg;
  reg [SEQS-1:0] seq_clash_reg;
  wire seq_clash = sos_pulse && seq_active_reg[sos_seq] && !seq_done_reg[sos_seq] &&
      !(res_valid && (res_seq == sos_seq));

  // held records
  reg [WB_UNITS-1:0] hold_valid_reg;
  reg [SEQ_W-1:0] hold_seq_reg[0:WB_UNITS-1];
  wire [WB_ALL_W-1:0] hold_data;
  wire [WB_UNITS-1:0] decide;
  wire [WB_UNITS-1:0] apply;
  wire [ZONE_W-1:0] apply_zone[0:WB_UNITS-1];
  wire [WB_UNITS-1:0] take;
  wire [WB_UNITS-1:0] stale;
  wire [WB_UNITS-1:0] overrun;

  genvar z;
  genvar u;
  genvar f;

  // bank copy at the sector start
  generate
    for (z = 0; z < ZONES; z = z + 1) begin : g_copy
      assign copy[z] = sos_pulse && (sos_zone == z) && pending_reg[z];
      assign update_pending[z] = pending_reg[z];
      assign zone_gen[ZONE_GEN_W*z+:ZONE_GEN_W] = gen_reg[z];
      assign zone_vga_init[7*z+:7] = live_reg[z][zone_field_lsb(ZF_VGA_INIT)+:7];
      assign zone_offset_init[7*z+:7] = live_reg[z][zone_field_lsb(ZF_OFFSET_INIT)+:7];
      assign zone_dc_fine[16*z+:16] = live_reg[z][zone_field_lsb(ZF_DC_FINE)+:16];
      assign zone_freq_init[16*z+:16] = live_reg[z][zone_field_lsb(ZF_FREQ_INIT)+:16];
      assign zone_taps[192*z+:192] = live_reg[z][zone_field_lsb(ZF_TAPS)+:192];
      assign zone_g1[8*z+:8] = live_reg[z][zone_field_lsb(ZF_G1)+:8];
      assign zone_g2[8*z+:8] = live_reg[z][zone_field_lsb(ZF_G2)+:8];
      assign zone_np_p1[80*z+:80] = live_reg[z][zone_field_lsb(ZF_NP_P1)+:80];
      assign zone_np_p2[80*z+:80] = live_reg[z][zone_field_lsb(ZF_NP_P2)+:80];
      assign zone_np_var[56*z+:56] = live_reg[z][zone_field_lsb(ZF_NP_VAR)+:56];
      assign zone_asym[8*z+:8] = live_reg[z][zone_field_lsb(ZF_ASYM)+:8];
      assign zone_agc_ref[16*z+:16] = live_reg[z][zone_field_lsb(ZF_AGC_REF)+:16];
      assign zone_dc_pre_shift[5*z+:5] = live_reg[z][zone_field_lsb(ZF_DC_PRE_SHIFT)+:5];
      assign zone_dc_dd_shift[5*z+:5] = live_reg[z][zone_field_lsb(ZF_DC_DD_SHIFT)+:5];
      assign zone_agc_pre_shift[5*z+:5] = live_reg[z][zone_field_lsb(ZF_AGC_PRE_SHIFT)+:5];
      assign zone_agc_dd_shift[5*z+:5] = live_reg[z][zone_field_lsb(ZF_AGC_DD_SHIFT)+:5];
      assign zone_acq_kp1[5*z+:5] = live_reg[z][zone_field_lsb(ZF_ACQ_KP1)+:5];
      assign zone_acq_kp2[5*z+:5] = live_reg[z][zone_field_lsb(ZF_ACQ_KP2)+:5];
      assign zone_acq_ki1[5*z+:5] = live_reg[z][zone_field_lsb(ZF_ACQ_KI1)+:5];
      assign zone_acq_ki2[5*z+:5] = live_reg[z][zone_field_lsb(ZF_ACQ_KI2)+:5];
      assign zone_trk_kp1[9*z+:9] = live_reg[z][zone_field_lsb(ZF_TRK_KP1)+:9];
      assign zone_trk_kp2[9*z+:9] = live_reg[z][zone_field_lsb(ZF_TRK_KP2)+:9];
      assign zone_trk_ki1[9*z+:9] = live_reg[z][zone_field_lsb(ZF_TRK_KI1)+:9];
      assign zone_trk_ki2[9*z+:9] = live_reg[z][zone_field_lsb(ZF_TRK_KI2)+:9];
      assign zone_freq_learned[z] = live_reg[z][zone_field_lsb(ZF_FREQ_LEARNED)];
      assign zone_freq_prog[16*z+:16] = live_reg[z][zone_field_lsb(ZF_FREQ_PROG)+:16];
      assign zone_eq_tap_shift[5*z+:5] = live_reg[z][zone_field_lsb(ZF_EQ_TAP_SHIFT)+:5];
      assign zone_eq_target_shift[5*z+:5] = live_reg[z][zone_field_lsb(ZF_EQ_TARGET_SHIFT)+:5];
      assign zone_ns_fine_step[3*z+:3] = live_reg[z][zone_field_lsb(ZF_NS_FINE_STEP)+:3];
      assign zone_ns_coarse_step[3*z+:3] = live_reg[z][zone_field_lsb(ZF_NS_COARSE_STEP)+:3];
    end
  endgenerate

  // record decisions
  generate
    for (u = 0; u < WB_UNITS; u = u + 1) begin : g_decide
      wire [ SEQ_W-1:0] seq = hold_seq_reg[u];
      wire [ SEQ_W-1:0] new_seq = wb_seq[SEQ_W*u+:SEQ_W];
      wire [ZONE_W-1:0] zone = seq_zone_reg[seq];

      assign apply_zone[u] = zone;
      assign decide[u] = hold_valid_reg[u] && seq_done_reg[seq];
      // a noise record can come after a start that found its seq without a result, and the
      // row then holds the later sector
      assign apply[u] = decide[u] && wb_enable[u] && (seq_code_reg[seq] == RES_HIT) &&
          (seq_gen_reg[seq] == gen_reg[zone]) && !copy[zone] &&
          !((u == WB_NS) && seq_clash_reg[seq]);

      // a new record, or a restart of the held record's seq, ends a record still waiting
      assign stale[u] = sos_pulse && (new_seq == sos_seq);
      assign take[u] = wb_valid[u] && !stale[u];
      assign overrun[u] = (hold_valid_reg[u] && !decide[u] &&
                           (wb_valid[u] || (sos_pulse && (seq == sos_seq)))) ||
          (wb_valid[u] && stale[u]);

      always @(posedge clk) begin
        if (!rst_n) begin
          hold_valid_reg[u] <= 1'b0;
          hold_seq_reg[u]   <= {SEQ_W{1'b0}};
        end else if (take[u]) begin
          hold_valid_reg[u] <= 1'b1;
          hold_seq_reg[u]   <= new_seq;
        end else if (decide[u] || (sos_pulse && (seq == sos_seq))) begin
          hold_valid_reg[u] <= 1'b0;
        end
      end

      // record data needs no reset, it is used only behind hold_valid_reg
      reg [wb_width(u)-1:0] data_reg;

      always @(posedge clk) begin
        if (take[u]) begin
          data_reg <= wb_data[wb_offset(u)+:wb_width(u)];
        end
      end

      assign hold_data[wb_offset(u)+:wb_width(u)] = data_reg;
    end
  endgenerate

  // field next state
  generate
    for (z = 0; z < ZONES; z = z + 1) begin : g_zone
      for (f = 0; f < ZONE_FIELDS; f = f + 1) begin : g_field
        localparam LSB = zone_field_lsb(f);
        localparam WIDTH = zone_field_width(f);
        localparam [REG_WORD_W-1:0] WORD = zone_field_word(f);
        localparam POS = zone_field_pos(f);
        localparam UNIT = ((f >= wb_first(
            WB_NS
        )) && (f < wb_first(
            WB_NS
        ) + wb_fields(
            WB_NS
        ))) ? WB_NS : ((f >= wb_first(
            WB_EQ
        )) && (f < wb_first(
            WB_EQ
        ) + wb_fields(
            WB_EQ
        ))) ? WB_EQ : ((f >= wb_first(
            WB_TR
        )) && (f < wb_first(
            WB_TR
        ) + wb_fields(
            WB_TR
        ))) ? WB_TR : ((f >= wb_first(
            WB_FE
        )) && (f < wb_first(
            WB_FE
        ) + wb_fields(
            WB_FE
        ))) ? WB_FE : -1;

        wire hit = stage_write && (stage_zone == z) && (stage_word == WORD);
        wire [WIDTH-1:0] mask = stage_wmask[POS+:WIDTH];
        wire [WIDTH-1:0] staged = staging_reg[z][LSB+:WIDTH];
        wire [WIDTH-1:0] live = live_reg[z][LSB+:WIDTH];

        assign staging_next[z][LSB+:WIDTH] =
            hit ? ((staged & ~mask) | (stage_wdata[POS+:WIDTH] & mask)) : staged;

        if (UNIT >= 0) begin : g_written_back
          localparam RECORD_LSB = wb_offset(UNIT) + LSB - wb_lsb(UNIT);
          wire written_back = apply[UNIT] && (apply_zone[UNIT] == z);

          assign live_next[z][LSB+:WIDTH] = copy[z] ? staged :
              written_back ? hold_data[RECORD_LSB+:WIDTH] : live;
        end else begin : g_fixed
          assign live_next[z][LSB+:WIDTH] = copy[z] ? staged : live;
        end
      end
    end
  endgenerate

  // banks, update bits and generations
  always @(posedge clk) begin : p_banks
    integer zone;
    if (!rst_n) begin
      for (zone = 0; zone < ZONES; zone = zone + 1) begin
        staging_reg[zone] <= ZONE_RESET;
        live_reg[zone] <= ZONE_RESET;
        gen_reg[zone] <= {ZONE_GEN_W{1'b0}};
      end
      pending_reg <= {ZONES{1'b0}};
    end else begin
      for (zone = 0; zone < ZONES; zone = zone + 1) begin
        staging_reg[zone] <= staging_next[zone];
        live_reg[zone] <= live_next[zone];
        if (copy[zone]) begin
          gen_reg[zone] <= gen_reg[zone] + 1'b1;
        end
      end
      pending_reg <= (pending_reg & ~copy) | update_request;
    end
  end

  // sector table
  always @(posedge clk) begin : p_sectors
    integer seq;
    if (!rst_n) begin
      seq_active_reg <= {SEQS{1'b0}};
      seq_done_reg   <= {SEQS{1'b0}};
      seq_clash_reg  <= {SEQS{1'b0}};
      for (seq = 0; seq < SEQS; seq = seq + 1) begin
        seq_zone_reg[seq] <= {ZONE_W{1'b0}};
        seq_gen_reg[seq]  <= {ZONE_GEN_W{1'b0}};
        seq_code_reg[seq] <= RES_HIT;
      end
    end else begin
      if (res_valid) begin
        seq_done_reg[res_seq] <= 1'b1;
        seq_code_reg[res_seq] <= res_code;
      end
      if (sos_pulse) begin
        seq_active_reg[sos_seq] <= 1'b1;
        seq_done_reg[sos_seq] <= 1'b0;
        seq_clash_reg[sos_seq] <= seq_clash;
        seq_zone_reg[sos_seq] <= sos_zone;
        seq_gen_reg[sos_seq] <= gen_reg[sos_zone] + {{(ZONE_GEN_W - 1) {1'b0}}, copy[sos_zone]};
      end
    end
  end

  // noise gear and epoch; a copy of noise registers that software wrote restarts the zone
  reg [NS_RECORDS_W-1:0] ns_records_reg[0:ZONES-1];
  reg [NS_EPOCH_W-1:0] ns_epoch_reg[0:ZONES-1];
  reg [ZONES-1:0] ns_written_reg;
  wire [ZONES-1:0] ns_restart = copy & ns_written_reg;
  wire np_write = stage_write && (stage_word >= WORD_NP_FIRST) && (stage_word <= WORD_NP_LAST);

  generate
    for (z = 0; z < ZONES; z = z + 1) begin : g_noise_gear
      wire [NS_RECORDS_W-1:0] coarse_records = live_reg[z][zone_field_lsb(
          ZF_NS_COARSE_RECORDS
      )+:NS_RECORDS_W];
      wire counted = apply[WB_NS] && (apply_zone[WB_NS] == z) &&
          (ns_records_reg[z] != {NS_RECORDS_W{1'b1}});

      assign zone_ns_coarse[z] = ns_records_reg[z] < coarse_records;
      assign zone_ns_epoch[NS_EPOCH_W*z+:NS_EPOCH_W] = ns_epoch_reg[z];
      assign ns_records[NS_RECORDS_W*z+:NS_RECORDS_W] = ns_records_reg[z];

      always @(posedge clk) begin
        if (!rst_n) begin
          ns_written_reg[z] <= 1'b0;
          ns_records_reg[z] <= {NS_RECORDS_W{1'b0}};
          ns_epoch_reg[z]   <= {NS_EPOCH_W{1'b0}};
        end else begin
          ns_written_reg[z] <= (ns_written_reg[z] && !copy[z]) || (np_write && (stage_zone == z));
          if (ns_restart[z]) begin
            ns_records_reg[z] <= {NS_RECORDS_W{1'b0}};
            ns_epoch_reg[z]   <= ns_epoch_reg[z] + 1'b1;
          end else if (counted) begin
            ns_records_reg[z] <= ns_records_reg[z] + 1'b1;
          end
        end
      end
    end
  endgenerate

  // events
  always @(posedge clk) begin
    if (!rst_n) begin
      evt_wb_overrun  <= 1'b0;
      evt_seq_overrun <= 1'b0;
    end else begin
      evt_wb_overrun  <= |overrun || wb_ns_reused;
      evt_seq_overrun <= seq_clash;
    end
  end

  // bank read
  wire [ZONE_BITS-1:0] read_bank = read_live ? live_reg[read_zone] : staging_reg[read_zone];
  wire [ZONE_FIELDS*REG_W-1:0] placed;

  generate
    for (f = 0; f < ZONE_FIELDS; f = f + 1) begin : g_place
      localparam LSB = zone_field_lsb(f);
      localparam WIDTH = zone_field_width(f);
      localparam POS = zone_field_pos(f);

      if (POS > 0) begin : g_low
        assign placed[REG_W*f+:POS] = {POS{1'b0}};
      end
      assign placed[REG_W*f+POS+:WIDTH] = read_bank[LSB+:WIDTH];
      if (POS + WIDTH < REG_W) begin : g_high
        assign placed[REG_W*f+POS+WIDTH+:REG_W-POS-WIDTH] = {(REG_W - POS - WIDTH) {1'b0}};
      end
    end
  endgenerate

  assign read_defined = ZONE_WORDS[read_word];

  always @(*) begin : p_read
    integer field;
    read_data = {REG_W{1'b0}};
    for (field = 0; field < ZONE_FIELDS; field = field + 1) begin
      if (read_word == zone_field_word(field)) begin
        read_data = read_data | placed[REG_W*field+:REG_W];
      end
    end
  end

endmodule
