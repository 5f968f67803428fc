module wrc_timing (
    input wire clk,
    input wire rst_n,

    // from the front end
    input wire        fe_valid,
    input wire [31:0] fe_data,
    input wire [ 3:0] fe_erase,
    input wire [21:0] fe_sb,
    input wire        fe_afe_step,

    // tracking error records of the equalizer
    input wire        te_valid,
    input wire [23:0] te_error,
    input wire [ 2:0] te_seq,

    // to the equalizer
    output wire        tr_valid,
    output wire [ 2:0] tr_count,
    output wire [39:0] tr_data,
    output wire [ 4:0] tr_erase,
    output wire [ 4:0] tr_track,
    output wire [21:0] tr_sb,

    // interpolation instants, for measurement only
    output wire [14:0] tr_index,
    output wire [39:0] tr_mu,

    // settings
    input wire [ 1:0] cfg_zps_skip,
    input wire        cfg_fit_en,
    input wire [15:0] cfg_freq_clamp,
    input wire [ 7:0] cfg_acq_bits,
    input wire [ 4:0] cfg_acq_gear,
    input wire [ 2:0] cfg_acq_comp,
    input wire        cfg_trk_en,
    input wire [11:0] cfg_trk_gear,
    input wire [63:0] zone_freq_init,
    input wire [ 3:0] zone_freq_learned,
    input wire [63:0] zone_freq_prog,
    input wire [31:0] zone_g1,
    input wire [31:0] zone_g2,
    input wire [19:0] zone_acq_kp1,
    input wire [19:0] zone_acq_kp2,
    input wire [19:0] zone_acq_ki1,
    input wire [19:0] zone_acq_ki2,
    input wire [35:0] zone_trk_kp1,
    input wire [35:0] zone_trk_kp2,
    input wire [35:0] zone_trk_ki1,
    input wire [35:0] zone_trk_ki2,

    // write-back, status and events
    output wire        wb_valid,
    output wire [ 2:0] wb_seq,
    output wire [15:0] wb_freq,
    output wire        st_fit_valid,
    output wire [15:0] st_fit_freq,
    output wire        evt_freq_sat,
    output wire        evt_phase_sat,
    output wire        evt_fit_clamp,
    output wire        evt_wb_clamp
);

  `include "wrc_defs.vh"

  localparam LANES = WRC_TR_LANES;
  localparam WORD_W = WRC_LANES * WRC_FE_W;
  localparam DATA_W = LANES * WRC_TR_W;
  localparam INDEX_W = 3;
  localparam MU_W = 8;
  localparam DELAY_WORDS = 24;
  localparam NUMBER_W = 8;
  localparam FREQ_W = 16;
  localparam I_W = 24;
  localparam ACQ_SHIFT_W = 5;
  localparam ACQ_COMP_W = 3;
  localparam GAIN_W = 9;

  // delay line slots around the nco word
  localparam SLOT_NCO = DELAY_WORDS - 1;
  localparam SLOT_NEXT = DELAY_WORDS - 2;
  localparam SLOT_AFTER = DELAY_WORDS - 3;

  integer                  lane;
  integer                  slot;

  wire                     step = fe_valid;

  // preamble estimator on the arriving words
  wire                     zps_ref;
  wire                     fit_ready;
  wire signed [   I_W-1:0] fit_freq;
  wire                     fit_clamped;
  wire                     load_ready;
  wire        [      24:0] load_phi;
  wire        [       1:0] load_q;

  wire                     sector_fit;
  wire signed [   I_W-1:0] sector_freq;
  wire signed [FREQ_W-1:0] sector_prog;
  wire        [FREQ_W-1:0] sector_clamp;

  wrc_timing_zps u_zps (
      .clk         (clk),
      .rst_n       (rst_n),
      .fe_valid    (fe_valid),
      .fe_data     (fe_data),
      .fe_erase    (fe_erase),
      .fe_sos      (fe_sb[WRC_SB_SOS]),
      .fe_eos      (fe_sb[WRC_SB_EOS]),
      .fe_afe_step (fe_afe_step),
      .cfg_zps_skip(cfg_zps_skip),
      .sector_fit  (sector_fit),
      .sector_freq (sector_freq),
      .sector_prog (sector_prog),
      .sector_clamp(sector_clamp),
      .zps_ref     (zps_ref),
      .fit_ready   (fit_ready),
      .fit_freq    (fit_freq),
      .fit_clamped (fit_clamped),
      .load_ready  (load_ready),
      .load_phi    (load_phi),
      .load_q      (load_q)
  );

  // delay line; the coefficients of word k are formed from its neighbours one step before its nco step
  reg                dl_valid_reg[0:DELAY_WORDS-1];
  reg                dl_ref_reg  [0:DELAY_WORDS-1];
  reg [  WORD_W-1:0] dl_data_reg [0:DELAY_WORDS-1];
  reg [         3:0] dl_erase_reg[0:DELAY_WORDS-1];
  reg [WRC_SB_W-1:0] dl_sb_reg   [0:DELAY_WORDS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < DELAY_WORDS; slot = slot + 1) begin
        dl_valid_reg[slot] <= 1'b0;
        dl_ref_reg[slot]   <= 1'b0;
        dl_data_reg[slot]  <= {WORD_W{1'b0}};
        dl_erase_reg[slot] <= 4'd0;
        dl_sb_reg[slot]    <= {WRC_SB_W{1'b0}};
      end
    end else if (step) begin
      dl_valid_reg[0] <= 1'b1;
      dl_ref_reg[0]   <= zps_ref;
      dl_data_reg[0]  <= fe_data;
      dl_erase_reg[0] <= fe_erase;
      dl_sb_reg[0]    <= fe_sb;
      for (slot = 1; slot < DELAY_WORDS; slot = slot + 1) begin
        dl_valid_reg[slot] <= dl_valid_reg[slot-1];
        dl_ref_reg[slot]   <= dl_ref_reg[slot-1];
        dl_data_reg[slot]  <= dl_data_reg[slot-1];
        dl_erase_reg[slot] <= dl_erase_reg[slot-1];
        dl_sb_reg[slot]    <= dl_sb_reg[slot-1];
      end
    end
  end

  // farrow coefficients of every base index
  wire [39:0] coef_t1;
  wire [79:0] coef_c1;
  wire [79:0] coef_c2;
  wire [79:0] coef_c3;
  wire [ 4:0] coef_erase;

  wrc_farrow_coef u_coef (
      .clk       (clk),
      .rst_n     (rst_n),
      .step      (step),
      .prev_data (dl_data_reg[SLOT_NCO][31:16]),
      .prev_erase(dl_erase_reg[SLOT_NCO][3:2]),
      .cur_data  (dl_data_reg[SLOT_NEXT]),
      .cur_erase (dl_erase_reg[SLOT_NEXT]),
      .next_data (dl_data_reg[SLOT_AFTER][15:0]),
      .next_erase(dl_erase_reg[SLOT_AFTER][1:0]),
      .coef_t1   (coef_t1),
      .coef_c1   (coef_c1),
      .coef_c2   (coef_c2),
      .coef_c3   (coef_c3),
      .coef_erase(coef_erase)
  );

  // sector sequence at the nco
  wire word_valid = dl_valid_reg[SLOT_NCO];
  wire [WRC_SB_W-1:0] word_sb = dl_sb_reg[SLOT_NCO];
  wire word_erased = word_valid && (dl_erase_reg[SLOT_NCO] != 4'd0);
  wire word_sos = word_valid && word_sb[WRC_SB_SOS];

  wire [1:0] cycle_q;
  wire [NUMBER_W-1:0] cycle_number;
  wire signed [23:0] correction;
  wire signed [23:0] integrator;

  wire [WRC_SEQ_W-1:0] sector_seq;
  wire [WRC_TARGET_W-1:0] sector_g1;
  wire [WRC_TARGET_W-1:0] sector_g2;
  wire [GAIN_W-1:0] sector_kp1;
  wire [GAIN_W-1:0] sector_kp2;
  wire [GAIN_W-1:0] sector_ki1;
  wire [GAIN_W-1:0] sector_ki2;
  wire load_next;
  wire commit;
  wire signed [I_W-1:0] commit_value;
  wire preset;
  wire take;
  wire take_first;
  wire take_pull;
  wire cycle_acq;
  wire cycle_link;
  wire [LANES-1:0] use_lanes;
  wire [LANES-1:0] labels;
  wire [LANES-1:0] track_lanes;
  wire [ACQ_SHIFT_W-1:0] acq_shift_p;
  wire [ACQ_SHIFT_W-1:0] acq_shift_i;
  wire [ACQ_COMP_W-1:0] acq_comp;

  wrc_timing_sector u_sector (
      .clk              (clk),
      .rst_n            (rst_n),
      .step             (step),
      .word_valid       (word_valid),
      .word_sb          (word_sb),
      .word_erased      (word_erased),
      .next_ref         (dl_valid_reg[SLOT_NEXT] && dl_ref_reg[SLOT_NEXT]),
      .next_eos         (dl_valid_reg[SLOT_NEXT] && dl_sb_reg[SLOT_NEXT][WRC_SB_EOS]),
      .after_ref        (dl_valid_reg[SLOT_AFTER] && dl_ref_reg[SLOT_AFTER]),
      .load_ready       (load_ready),
      .fit_ready        (fit_ready),
      .fit_word         (fit_freq[I_W-1:I_W-FREQ_W]),
      .fit_clamped      (fit_clamped),
      .integrator       (integrator),
      .cycle_number     (cycle_number),
      .cycle_q          (cycle_q),
      .cfg_fit_en       (cfg_fit_en),
      .cfg_freq_clamp   (cfg_freq_clamp),
      .cfg_acq_bits     (cfg_acq_bits),
      .cfg_acq_gear     (cfg_acq_gear),
      .cfg_acq_comp     (cfg_acq_comp),
      .cfg_trk_en       (cfg_trk_en),
      .cfg_trk_gear     (cfg_trk_gear),
      .zone_freq_init   (zone_freq_init),
      .zone_freq_learned(zone_freq_learned),
      .zone_freq_prog   (zone_freq_prog),
      .zone_g1          (zone_g1),
      .zone_g2          (zone_g2),
      .zone_acq_kp1     (zone_acq_kp1),
      .zone_acq_kp2     (zone_acq_kp2),
      .zone_acq_ki1     (zone_acq_ki1),
      .zone_acq_ki2     (zone_acq_ki2),
      .zone_trk_kp1     (zone_trk_kp1),
      .zone_trk_kp2     (zone_trk_kp2),
      .zone_trk_ki1     (zone_trk_ki1),
      .zone_trk_ki2     (zone_trk_ki2),
      .sector_fit       (sector_fit),
      .sector_freq      (sector_freq),
      .sector_prog      (sector_prog),
      .sector_clamp     (sector_clamp),
      .sector_seq       (sector_seq),
      .sector_g1        (sector_g1),
      .sector_g2        (sector_g2),
      .sector_kp1       (sector_kp1),
      .sector_kp2       (sector_kp2),
      .sector_ki1       (sector_ki1),
      .sector_ki2       (sector_ki2),
      .load_next        (load_next),
      .commit           (commit),
      .commit_value     (commit_value),
      .preset           (preset),
      .take             (take),
      .take_first       (take_first),
      .take_pull        (take_pull),
      .cycle_acq        (cycle_acq),
      .cycle_link       (cycle_link),
      .cycle_use        (use_lanes),
      .cycle_label      (labels),
      .cycle_track      (track_lanes),
      .cycle_acq_p      (acq_shift_p),
      .cycle_acq_i      (acq_shift_i),
      .cycle_acq_comp   (acq_comp),
      .wb_valid         (wb_valid),
      .wb_seq           (wb_seq),
      .wb_freq          (wb_freq),
      .st_fit_valid     (st_fit_valid),
      .st_fit_freq      (st_fit_freq),
      .evt_fit_clamp    (evt_fit_clamp),
      .evt_wb_clamp     (evt_wb_clamp)
  );

  // nco
  wire [ 2:0] inst_count;
  wire [14:0] inst_index;
  wire [39:0] inst_mu;
  wire [25:0] nco_phase;

  wrc_nco u_nco (
      .clk           (clk),
      .rst_n         (rst_n),
      .step          (step),
      .cycle_valid   (word_valid),
      .sector_start  (word_sos),
      .load          (load_next),
      .load_phi      (load_phi),
      .load_q        (load_q),
      .correction    (correction),
      .integrator    (integrator),
      .inst_count_reg(inst_count),
      .inst_index_reg(inst_index),
      .inst_mu_reg   (inst_mu),
      .cycle_q       (cycle_q),
      .cycle_number  (cycle_number),
      .phase         (nco_phase)
  );

  // cycle control, carried with the instants
  localparam CTL_W = 1 + 1 + 1 + LANES + LANES + LANES + 2 * ACQ_SHIFT_W + ACQ_COMP_W + WRC_SB_W;
  localparam CTL_SB_LSB = 0;
  localparam CTL_COMP_LSB = CTL_SB_LSB + WRC_SB_W;
  localparam CTL_AI_LSB = CTL_COMP_LSB + ACQ_COMP_W;
  localparam CTL_AP_LSB = CTL_AI_LSB + ACQ_SHIFT_W;
  localparam CTL_TRACKS_LSB = CTL_AP_LSB + ACQ_SHIFT_W;
  localparam CTL_LABEL_LSB = CTL_TRACKS_LSB + LANES;
  localparam CTL_USE_LSB = CTL_LABEL_LSB + LANES;
  localparam CTL_LINK = CTL_USE_LSB + LANES;
  localparam CTL_ACQ = CTL_LINK + 1;
  localparam CTL_VALID = CTL_ACQ + 1;

  wire [CTL_W-1:0] ctl_now = {
    word_valid,
    cycle_acq,
    cycle_link,
    use_lanes,
    labels,
    track_lanes,
    acq_shift_p,
    acq_shift_i,
    acq_comp,
    word_sb
  };

  reg [CTL_W-1:0] ctl1_reg;
  reg [CTL_W-1:0] ctl2_reg;
  reg [CTL_W-1:0] ctl3_reg;
  reg [CTL_W-1:0] ctl4_reg;

  reg [2:0] count2_reg;
  reg [2:0] count3_reg;
  reg [14:0] index2_reg;
  reg [14:0] index3_reg;
  reg [39:0] mu2_reg;
  reg [39:0] mu3_reg;

  reg tr_valid_reg;
  reg [2:0] tr_count_reg;
  reg [14:0] tr_index_reg;
  reg [39:0] tr_mu_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctl1_reg     <= {CTL_W{1'b0}};
      ctl2_reg     <= {CTL_W{1'b0}};
      ctl3_reg     <= {CTL_W{1'b0}};
      ctl4_reg     <= {CTL_W{1'b0}};
      count2_reg   <= 3'd0;
      count3_reg   <= 3'd0;
      index2_reg   <= 15'd0;
      index3_reg   <= 15'd0;
      mu2_reg      <= 40'd0;
      mu3_reg      <= 40'd0;
      tr_valid_reg <= 1'b0;
      tr_count_reg <= 3'd0;
      tr_index_reg <= 15'd0;
      tr_mu_reg    <= 40'd0;
    end else begin
      tr_valid_reg <= step && ctl3_reg[CTL_W-1];
      if (step) begin
        ctl1_reg     <= ctl_now;
        ctl2_reg     <= ctl1_reg;
        ctl3_reg     <= ctl2_reg;
        ctl4_reg     <= ctl3_reg;
        count2_reg   <= inst_count;
        count3_reg   <= count2_reg;
        index2_reg   <= inst_index;
        index3_reg   <= index2_reg;
        mu2_reg      <= inst_mu;
        mu3_reg      <= mu2_reg;
        tr_count_reg <= count3_reg;
        tr_index_reg <= index3_reg;
        tr_mu_reg    <= mu3_reg;
      end
    end
  end

  // interpolator lanes
  wire [DATA_W-1:0] lane_sample;
  wire [ LANES-1:0] lane_erase;

  genvar g;
  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wrc_farrow_lane u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .step      (step),
          .coef_t1   (coef_t1),
          .coef_c1   (coef_c1),
          .coef_c2   (coef_c2),
          .coef_c3   (coef_c3),
          .coef_erase(coef_erase),
          .lane_on   (g < inst_count),
          .index     (inst_index[INDEX_W*g+:INDEX_W]),
          .mu        (inst_mu[MU_W*g+:MU_W]),
          .sample_reg(lane_sample[WRC_TR_W*g+:WRC_TR_W]),
          .erase_reg (lane_erase[g])
      );
    end
  endgenerate

  // lanes past the count read as zero
  reg [DATA_W-1:0] out_data;
  reg [ LANES-1:0] out_erase;
  reg [ LANES-1:0] out_track;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      out_data[WRC_TR_W*lane+:WRC_TR_W] = (lane[2:0] < tr_count_reg) ? lane_sample[WRC_TR_W*lane+:WRC_TR_W] :
                                                                        {WRC_TR_W{1'b0}};
      out_erase[lane] = (lane[2:0] < tr_count_reg) && lane_erase[lane];
      out_track[lane] = (lane[2:0] < tr_count_reg) && ctl4_reg[CTL_TRACKS_LSB+lane];
    end
  end

  assign tr_valid = tr_valid_reg;
  assign tr_count = tr_count_reg;
  assign tr_data  = out_data;
  assign tr_erase = out_erase;
  assign tr_track = out_track;
  assign tr_sb    = ctl4_reg[WRC_SB_W-1:0];
  assign tr_index = tr_index_reg;
  assign tr_mu    = tr_mu_reg;

  // tracking take in the nco step of a tracking cycle, with that cycle's gear
  wire signed [37:0] track_product_p;
  wire signed [37:0] track_product_i;
  wire        [ 5:0] track_shift_p;
  wire        [ 5:0] track_shift_i;

  wrc_timing_dd u_dd (
      .clk          (clk),
      .rst_n        (rst_n),
      .step         (step),
      .te_valid     (te_valid),
      .te_error     (te_error),
      .te_seq       (te_seq),
      .sector_seq   (sector_seq),
      .sector_g1    (sector_g1),
      .sector_g2    (sector_g2),
      .sector_kp1   (sector_kp1),
      .sector_kp2   (sector_kp2),
      .sector_ki1   (sector_ki1),
      .sector_ki2   (sector_ki2),
      .take         (take),
      .take_first   (take_first),
      .take_pull    (take_pull),
      .product_p_reg(track_product_p),
      .product_i_reg(track_product_i),
      .shift_p_reg  (track_shift_p),
      .shift_i_reg  (track_shift_i)
  );

  // loop filter
  wrc_timing_loop u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .step             (step),
      .track_product_p  (track_product_p),
      .track_product_i  (track_product_i),
      .track_shift_p    (track_shift_p),
      .track_shift_i    (track_shift_i),
      .cycle_valid      (ctl4_reg[CTL_VALID]),
      .cycle_acq        (ctl4_reg[CTL_ACQ]),
      .cycle_link       (ctl4_reg[CTL_LINK]),
      .cycle_use        (ctl4_reg[CTL_USE_LSB+:LANES]),
      .cycle_label      (ctl4_reg[CTL_LABEL_LSB+:LANES]),
      .cycle_count      (tr_count_reg),
      .cycle_data       (out_data),
      .cycle_erase      (out_erase),
      .acq_shift_p      (ctl4_reg[CTL_AP_LSB+:ACQ_SHIFT_W]),
      .acq_shift_i      (ctl4_reg[CTL_AI_LSB+:ACQ_SHIFT_W]),
      .acq_comp         (ctl4_reg[CTL_COMP_LSB+:ACQ_COMP_W]),
      .clear            (step && load_next),
      .commit           (commit),
      .commit_value     (commit_value),
      .preset           (preset),
      .preset_value     (fit_freq),
      .correction       (correction),
      .integrator       (integrator),
      .evt_freq_sat_reg (evt_freq_sat),
      .evt_phase_sat_reg(evt_phase_sat)
  );

endmodule
