module wrc_framer (
    input wire clk,
    input wire rst_n,

    // aligned equalized samples and tentative decisions
    input wire        al_valid,
    input wire [31:0] al_data,
    input wire [ 3:0] al_dec,
    input wire [21:0] al_sb,
    // only the target bits of the descriptor are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [35:0] al_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // realigned sector stream
    output wire        fr_valid,
    output wire [31:0] fr_data,
    output wire [21:0] fr_sb,
    output wire [35:0] fr_desc,

    // settings
    input wire [31:0] cfg_primary_mark,
    input wire [31:0] cfg_alternate_mark,
    input wire [ 5:0] cfg_primary_threshold,
    input wire [ 5:0] cfg_alternate_threshold,
    input wire [11:0] cfg_search_window,
    input wire [15:0] cfg_codeword_length,

    // sector result
    output wire       res_valid,
    output wire [2:0] res_seq,
    output wire [1:0] res_code,

    output wire evt_sync_miss,
    output wire evt_abort,
    output wire evt_abort_early,
    output wire evt_alternate
);

  `include "wrc_defs.vh"

  localparam TARGET_PAIR_W = 2 * WRC_TARGET_W;

  wire        search_valid;
  wire [31:0] search_data;
  wire [21:0] search_sb;
  wire [15:0] search_target;
  wire [13:0] search_word;
  wire [11:0] search_window;
  wire [15:0] search_length;
  wire [ 3:0] search_state;
  wire [ 3:0] search_primary_hit;
  wire [ 3:0] search_alternate_hit;

  wire        rec_create;
  wire [ 1:0] rec_phase;
  wire [15:0] rec_length;
  wire [21:0] rec_sb;
  wire [35:0] rec_desc;
  wire        rec_end;
  wire [15:0] rec_end_bit;
  wire        rec_abort;

  wrc_framer_search u_search (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_valid            (al_valid),
      .s_data             (al_data),
      .s_dec              (al_dec),
      .s_sb               (al_sb),
      .s_target           (al_desc[TARGET_PAIR_W-1:0]),
      .primary_mark       (cfg_primary_mark),
      .alternate_mark     (cfg_alternate_mark),
      .primary_threshold  (cfg_primary_threshold),
      .alternate_threshold(cfg_alternate_threshold),
      .search_window      (cfg_search_window),
      .codeword_length    (cfg_codeword_length),
      .m_valid            (search_valid),
      .m_data             (search_data),
      .m_sb               (search_sb),
      .m_target           (search_target),
      .m_word             (search_word),
      .m_window           (search_window),
      .m_length           (search_length),
      .m_state            (search_state),
      .m_primary_hit      (search_primary_hit),
      .m_alternate_hit    (search_alternate_hit)
  );

  wrc_framer_track u_track (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_valid        (search_valid),
      .s_sb           (search_sb),
      .s_target       (search_target),
      .s_word         (search_word),
      .s_primary_hit  (search_primary_hit),
      .s_alternate_hit(search_alternate_hit),
      .s_state        (search_state),
      .s_window       (search_window),
      .s_length       (search_length),
      .rec_create     (rec_create),
      .rec_phase      (rec_phase),
      .rec_length     (rec_length),
      .rec_sb         (rec_sb),
      .rec_desc       (rec_desc),
      .rec_end        (rec_end),
      .rec_end_bit    (rec_end_bit),
      .rec_abort      (rec_abort),
      .res_valid      (res_valid),
      .res_seq        (res_seq),
      .res_code       (res_code),
      .evt_sync_miss  (evt_sync_miss),
      .evt_abort      (evt_abort),
      .evt_abort_early(evt_abort_early),
      .evt_alternate  (evt_alternate)
  );

  wrc_framer_output u_output (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (search_valid),
      .s_data     (search_data),
      .rec_create (rec_create),
      .rec_phase  (rec_phase),
      .rec_length (rec_length),
      .rec_sb     (rec_sb),
      .rec_desc   (rec_desc),
      .rec_end    (rec_end),
      .rec_end_bit(rec_end_bit),
      .rec_abort  (rec_abort),
      .fr_valid   (fr_valid),
      .fr_data    (fr_data),
      .fr_sb      (fr_sb),
      .fr_desc    (fr_desc)
  );

endmodule
