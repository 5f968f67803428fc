module wrc_noise_stats (
    input wire clk,
    input wire rst_n,

    // framer stream
    input wire        fr_valid,
    input wire [31:0] fr_data,
    input wire [21:0] fr_sb,
    // the codeword length is not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [35:0] fr_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // line-rate decisions
    input wire       ns_valid,
    input wire [3:0] ns_dec,
    input wire [3:0] ns_keep,
    input wire       ns_first,
    input wire       ns_last,
    // runs are matched by order, not by tag
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [7:0] ns_tag,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire evt_pool_exhausted,

    // zone fields and settings
    input wire [319:0] zone_np_p1,
    input wire [319:0] zone_np_p2,
    input wire [223:0] zone_np_var,
    input wire         cfg_ns_freeze,
    input wire [  2:0] cfg_ns_pred_step,
    input wire [  3:0] cfg_ns_var_shift,
    input wire [  3:0] cfg_ns_snr_margin,

    // write-back record
    output wire        wb_valid,
    output wire [ 2:0] wb_seq,
    output wire [79:0] wb_p1,
    output wire [79:0] wb_p2,
    output wire [55:0] wb_var,

    // status
    output wire         stat_valid,
    output wire [  2:0] stat_seq,
    output wire [ 15:0] stat_snr,
    output wire [ 16:0] stat_bits,
    output wire [191:0] stat_mse,
    output wire         evt_done,
    output wire         evt_discard
);

  // only some of the shared definitions are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wrc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = 32;
  localparam ENTRY_W = 5;
  localparam RING_WORDS = 1024;
  localparam RING_W = 10;
  localparam BEAT_W = 14;
  localparam COEF_W = 80;
  localparam VAR_W = 56;
  localparam DESC_W = 252;
  localparam HISTORY_W = 16;
  localparam ZONES = 4;
  localparam SNR_W = 16;
  localparam MARGIN_W = 4;
  localparam BOUND_W = 27;

  localparam [31:0] COEF_STRIDE = COEF_W;
  localparam [31:0] VAR_STRIDE = VAR_W;

  // sector capture from the framer stream
  wire                  word_sos = fr_valid && fr_sb[WRC_SB_SOS];
  wire                  word_head = fr_valid && fr_sb[WRC_SB_HEAD];
  wire                  word_cws = fr_valid && fr_sb[WRC_SB_CWS];
  wire                  word_cwe = fr_valid && fr_sb[WRC_SB_CWE];
  wire                  word_eos = fr_valid && fr_sb[WRC_SB_EOS];
  wire                  word_abort = fr_sb[WRC_SB_ABORT];
  wire [WRC_ZONE_W-1:0] word_zone = fr_sb[WRC_SB_ZONE_LSB+:WRC_ZONE_W];
  wire [          31:0] zone_index = {{(32 - WRC_ZONE_W) {1'b0}}, word_zone};

  reg                   drop_reg;
  reg                   store_reg;
  reg                   taken_reg;
  reg  [    COEF_W-1:0] stage_p1_reg;
  reg  [    COEF_W-1:0] stage_p2_reg;
  reg  [     VAR_W-1:0] stage_var_reg;
  reg  [           7:0] stage_g1_reg;
  reg  [           7:0] stage_g2_reg;
  reg  [           3:0] stage_state_reg;
  reg  [ HISTORY_W-1:0] stage_history_reg;
  reg  [           2:0] stage_seq_reg;
  reg                   stage_freeze_reg;
  reg  [           2:0] stage_step_reg;
  reg  [           3:0] stage_shift_reg;
  reg  [  WRC_ZONE_W-1:0] stage_zone_reg;
  reg  [    MARGIN_W-1:0] stage_margin_reg;

  // queue of taken sectors
  reg  [     ENTRY_W:0] write_entry_reg;
  reg  [     ENTRY_W:0] beat_entry_reg;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [     ENTRY_W:0] free_entry_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [      RING_W:0] ring_write_reg;
  reg  [    RING_W-1:0] entry_base_reg                                       [0:ENTRIES-1];
  reg  [           2:0] entry_seq_reg                                        [0:ENTRIES-1];
  reg                   entry_freeze_reg                                     [0:ENTRIES-1];
  reg  [           2:0] entry_step_reg                                       [0:ENTRIES-1];
  reg  [           3:0] entry_shift_reg                                      [0:ENTRIES-1];
  reg                   entry_abort_reg                                      [0:ENTRIES-1];
  reg  [  WRC_ZONE_W-1:0] entry_zone_reg                                       [0:ENTRIES-1];
  reg  [    MARGIN_W-1:0] entry_margin_reg                                     [0:ENTRIES-1];

  wire                  take = word_cws && !drop_reg;
  wire [   ENTRY_W-1:0] take_entry = write_entry_reg[ENTRY_W-1:0];
  wire [   ENTRY_W-1:0] last_entry = write_entry_reg[ENTRY_W-1:0] - 1'b1;
  wire                  ring_write = take || (store_reg && fr_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg        <= 1'b0;
      store_reg       <= 1'b0;
      taken_reg       <= 1'b0;
      write_entry_reg <= {(ENTRY_W + 1) {1'b0}};
      ring_write_reg  <= {(RING_W + 1) {1'b0}};
    end else begin
      if (word_sos) begin
        drop_reg  <= evt_pool_exhausted;
        taken_reg <= 1'b0;
        store_reg <= 1'b0;
      end else if (evt_pool_exhausted && !taken_reg) begin
        drop_reg <= 1'b1;
      end
      if (take) begin
        taken_reg       <= 1'b1;
        store_reg       <= !word_cwe;
        write_entry_reg <= write_entry_reg + 1'b1;
      end else if (store_reg && word_cwe) begin
        store_reg <= 1'b0;
      end
      if (ring_write) begin
        ring_write_reg <= ring_write_reg + 1'b1;
      end
    end
  end

  // sector start commits the zone fields
  always @(posedge clk) begin
    if (word_sos) begin
      stage_p1_reg     <= zone_np_p1[zone_index*COEF_STRIDE+:COEF_W];
      stage_p2_reg     <= zone_np_p2[zone_index*COEF_STRIDE+:COEF_W];
      stage_var_reg    <= zone_np_var[zone_index*VAR_STRIDE+:VAR_W];
      stage_g1_reg     <= fr_desc[WRC_DESC_G1_LSB+:WRC_TARGET_W];
      stage_g2_reg     <= fr_desc[WRC_DESC_G2_LSB+:WRC_TARGET_W];
      stage_state_reg  <= fr_desc[WRC_DESC_STATE_LSB+:WRC_STATE_W];
      stage_seq_reg    <= fr_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W];
      stage_freeze_reg <= cfg_ns_freeze;
      stage_step_reg   <= cfg_ns_pred_step;
      stage_shift_reg  <= cfg_ns_var_shift;
      stage_zone_reg   <= word_zone;
      stage_margin_reg <= cfg_ns_snr_margin;
    end
    if (word_head && !word_cws) begin
      stage_history_reg <= fr_data[31:16];
    end
  end

  always @(posedge clk) begin
    if (take) begin
      entry_base_reg[take_entry]   <= ring_write_reg[RING_W-1:0];
      entry_seq_reg[take_entry]    <= stage_seq_reg;
      entry_freeze_reg[take_entry] <= stage_freeze_reg;
      entry_step_reg[take_entry]   <= stage_step_reg;
      entry_shift_reg[take_entry]  <= stage_shift_reg;
      entry_abort_reg[take_entry]  <= word_eos && word_abort;
      entry_zone_reg[take_entry]   <= stage_zone_reg;
      entry_margin_reg[take_entry] <= stage_margin_reg;
    end else if (word_eos && taken_reg) begin
      entry_abort_reg[last_entry] <= word_abort;
    end
  end

  // samples and committed values
  wire [       31:0] ring_data;
  wire [ DESC_W-1:0] desc_data;

  wire [ BEAT_W-1:0] beat_index;
  wire [ENTRY_W-1:0] beat_entry = beat_entry_reg[ENTRY_W-1:0];
  wire [ RING_W-1:0] ring_read_addr = entry_base_reg[beat_entry] + beat_index[RING_W-1:0];

  wrc_ram_1r1w #(
      .DEPTH(RING_WORDS),
      .WIDTH(32)
  ) u_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ring_write),
      .wr_addr(ring_write_reg[RING_W-1:0]),
      .wr_data(fr_data),
      .rd_en  (ns_valid),
      .rd_addr(ring_read_addr),
      .rd_data(ring_data)
  );

  wrc_ram_1r1w #(
      .DEPTH(ENTRIES),
      .WIDTH(DESC_W)
  ) u_desc (
      .clk(clk),
      .rst_n(rst_n),
      .wr_en(take),
      .wr_addr(take_entry),
      .wr_data({
        stage_history_reg,
        stage_state_reg,
        stage_g2_reg,
        stage_g1_reg,
        stage_var_reg,
        stage_p2_reg,
        stage_p1_reg
      }),
      .rd_en(ns_valid && ns_first),
      .rd_addr(beat_entry),
      .rd_data(desc_data)
  );

  // beat sequencing (N0)
  reg [BEAT_W-1:0] beat_count_reg;

  assign beat_index = ns_first ? {BEAT_W{1'b0}} : beat_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat_count_reg <= {BEAT_W{1'b0}};
      beat_entry_reg <= {(ENTRY_W + 1) {1'b0}};
    end else if (ns_valid) begin
      beat_count_reg <= beat_index + 1'b1;
      if (ns_last) begin
        beat_entry_reg <= beat_entry_reg + 1'b1;
      end
    end
  end

  reg               n1_valid_reg;
  reg               n1_first_reg;
  reg               n1_last_reg;
  reg               n1_block_first_reg;
  reg               n1_block_end_reg;
  reg               n1_block_low_reg;
  reg               n1_block_zero_reg;
  reg               n1_parity_reg;
  reg [ENTRY_W-1:0] n1_entry_reg;
  reg [        3:0] n1_dec_reg;
  reg [        3:0] n1_keep_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      n1_valid_reg <= 1'b0;
      n1_first_reg <= 1'b0;
      n1_last_reg  <= 1'b0;
    end else begin
      n1_valid_reg <= ns_valid;
      n1_first_reg <= ns_valid && ns_first;
      n1_last_reg  <= ns_valid && ns_last;
    end
  end

  always @(posedge clk) begin
    n1_block_first_reg <= (beat_index[3:0] == 4'd0);
    n1_block_end_reg   <= (beat_index[3:0] == 4'd15) || ns_last;
    n1_block_low_reg   <= (beat_index[BEAT_W-1:5] == {(BEAT_W - 5) {1'b0}});
    n1_block_zero_reg  <= (beat_index[BEAT_W-1:4] == {(BEAT_W - 4) {1'b0}});
    n1_parity_reg      <= beat_index[4];
    n1_entry_reg       <= beat_entry;
    n1_dec_reg         <= ns_dec;
    n1_keep_reg        <= ns_keep;
  end

  // bit pipeline and block accumulation
  wire               blk_valid;
  wire               blk_zero;
  wire               blk_parity;
  wire               blk_last;
  wire [ENTRY_W-1:0] blk_entry;
  wire [      271:0] blk_d;
  wire [       63:0] blk_s1;
  wire [       63:0] blk_s2;
  wire [       35:0] sec_se;
  wire [       35:0] sec_si;
  wire [       16:0] sec_bits;
  wire [       79:0] ctx_p1;
  wire [       79:0] ctx_p2;
  wire [      191:0] ctx_v;
  wire [      159:0] slot_p1;
  wire [      159:0] slot_p2;
  wire [      383:0] slot_v;

  wrc_noise_stats_bits #(
      .ENTRY_W(ENTRY_W)
  ) u_bits (
      .clk           (clk),
      .rst_n         (rst_n),
      .in_valid      (n1_valid_reg),
      .in_first      (n1_first_reg),
      .in_last       (n1_last_reg),
      .in_block_first(n1_block_first_reg),
      .in_block_end  (n1_block_end_reg),
      .in_block_low  (n1_block_low_reg),
      .in_block_zero (n1_block_zero_reg),
      .in_parity     (n1_parity_reg),
      .in_entry      (n1_entry_reg),
      .in_dec        (n1_dec_reg),
      .in_keep       (n1_keep_reg),
      .in_samples    (ring_data),
      .desc_p1       (desc_data[79:0]),
      .desc_p2       (desc_data[159:80]),
      .desc_var      (desc_data[215:160]),
      .desc_g1       (desc_data[223:216]),
      .desc_g2       (desc_data[231:224]),
      .desc_state    (desc_data[235:232]),
      .desc_history  (desc_data[251:236]),
      .slot_p1       (slot_p1),
      .slot_p2       (slot_p2),
      .slot_v        (slot_v),
      .blk_valid     (blk_valid),
      .blk_zero      (blk_zero),
      .blk_parity    (blk_parity),
      .blk_last      (blk_last),
      .blk_entry     (blk_entry),
      .blk_d         (blk_d),
      .blk_s1        (blk_s1),
      .blk_s2        (blk_s2),
      .sec_se        (sec_se),
      .sec_si        (sec_si),
      .sec_bits      (sec_bits),
      .ctx_p1        (ctx_p1),
      .ctx_p2        (ctx_p2),
      .ctx_v         (ctx_v)
  );

  // block updates and the sector report
  wire               report_now;
  wire [ENTRY_W-1:0] report_entry;
  wire [ENTRY_W-1:0] bound_entry;
  reg                report_check_reg;
  reg  [BOUND_W-1:0] report_bound_reg;

  wrc_noise_stats_update #(
      .ENTRY_W(ENTRY_W),
      .BOUND_W(BOUND_W)
  ) u_update (
      .clk          (clk),
      .rst_n        (rst_n),
      .blk_valid    (blk_valid),
      .blk_zero     (blk_zero),
      .blk_parity   (blk_parity),
      .blk_last     (blk_last),
      .blk_entry    (blk_entry),
      .blk_d        (blk_d),
      .blk_s1       (blk_s1),
      .blk_s2       (blk_s2),
      .sec_se       (sec_se),
      .sec_si       (sec_si),
      .sec_bits     (sec_bits),
      .ctx_p1       (ctx_p1),
      .ctx_p2       (ctx_p2),
      .ctx_v        (ctx_v),
      .blk_freeze   (entry_freeze_reg[blk_entry]),
      .blk_step     (entry_step_reg[blk_entry]),
      .blk_shift    (entry_shift_reg[blk_entry]),
      .slot_p1      (slot_p1),
      .slot_p2      (slot_p2),
      .slot_v       (slot_v),
      .report_now   (report_now),
      .report_entry (report_entry),
      .report_abort (entry_abort_reg[report_entry]),
      .report_freeze(entry_freeze_reg[report_entry]),
      .report_seq   (entry_seq_reg[report_entry]),
      .bound_entry  (bound_entry),
      .report_check (report_check_reg),
      .report_bound (report_bound_reg),
      .wb_valid     (wb_valid),
      .wb_seq       (wb_seq),
      .wb_p1        (wb_p1),
      .wb_p2        (wb_p2),
      .wb_var       (wb_var),
      .stat_valid   (stat_valid),
      .stat_seq     (stat_seq),
      .stat_snr     (stat_snr),
      .stat_bits    (stat_bits),
      .stat_mse     (stat_mse),
      .evt_done     (evt_done),
      .evt_discard  (evt_discard)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      free_entry_reg <= {(ENTRY_W + 1) {1'b0}};
    end else if (report_now) begin
      free_entry_reg <= free_entry_reg + 1'b1;
    end
  end

  // running snr estimate of each zone
  reg  [     SNR_W-1:0] estimate_reg                   [0:ZONES-1];
  reg  [     ZONES-1:0] known_reg;
  reg  [WRC_ZONE_W-1:0] report_zone_reg;

  wire [WRC_ZONE_W-1:0] bound_zone = entry_zone_reg[bound_entry];
  wire [  MARGIN_W-1:0] bound_margin = entry_margin_reg[bound_entry];
  wire [     SNR_W-1:0] bound_estimate = estimate_reg[bound_zone];

  // records below the estimate by more than the margin are withheld
  always @(posedge clk) begin
    report_check_reg <= known_reg[bound_zone] && (bound_margin != {MARGIN_W{1'b0}});
    report_bound_reg <= {bound_estimate[SNR_W-1], bound_estimate, 10'd0} -
        {{(BOUND_W - MARGIN_W - 13) {1'b0}}, bound_margin, 13'd0} - 27'd512;
    if (report_now) begin
      report_zone_reg <= entry_zone_reg[report_entry];
    end
  end

  wire [     SNR_W-1:0] report_estimate = estimate_reg[report_zone_reg];
  wire [       SNR_W:0] estimate_error = {stat_snr[SNR_W-1], stat_snr} -
      {report_estimate[SNR_W-1], report_estimate};
  wire [     SNR_W-1:0] estimate_step = {estimate_error[SNR_W], estimate_error[SNR_W:2]};
  wire [     SNR_W-1:0] estimate_next = report_estimate + estimate_step;
  wire                  estimate_load = stat_valid && (stat_bits != 17'd0);

  integer zone;
  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= {ZONES{1'b0}};
      for (zone = 0; zone < ZONES; zone = zone + 1) begin
        estimate_reg[zone] <= {SNR_W{1'b0}};
      end
    end else if (estimate_load) begin
      known_reg[report_zone_reg] <= 1'b1;
      estimate_reg[report_zone_reg] <= known_reg[report_zone_reg] ? estimate_next : stat_snr;
    end
  end

endmodule
