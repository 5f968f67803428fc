module wrc_detector_bank (
    input wire clk,
    input wire rst_n,

    // framer stream
    input wire        fr_valid,
    input wire [31:0] fr_data,
    input wire [21:0] fr_sb,
    input wire [35:0] fr_desc,

    // sample buffer slot taken by the sector, a cycle after its SOS word
    input wire [5:0] sector_take,

    // zone coefficients
    input wire [319:0] zone_np_p1,
    input wire [319:0] zone_np_p2,
    input wire [223:0] zone_np_var,

    // line llr stream
    output wire        m_axis_llr_tvalid,
    input  wire        m_axis_llr_tready,
    output wire [31:0] m_axis_llr_tdata,
    output wire [ 3:0] m_axis_llr_tkeep,
    output wire        m_axis_llr_tlast,
    output wire [15:0] m_axis_llr_tuser,

    // replay llr stream
    output wire        m_axis_rllr_tvalid,
    input  wire        m_axis_rllr_tready,
    output wire [31:0] m_axis_rllr_tdata,
    output wire [ 3:0] m_axis_rllr_tkeep,
    output wire        m_axis_rllr_tlast,
    output wire [15:0] m_axis_rllr_tuser,

    // line decisions for the noise statistics
    output wire       ns_valid,
    output wire [3:0] ns_dec,
    output wire [3:0] ns_keep,
    output wire       ns_first,
    output wire       ns_last,
    output wire [7:0] ns_tag,

    // sample buffer
    output wire         snap_valid,
    output wire         snap_ok,
    output wire [  3:0] snap_set,
    input  wire         pin_valid,
    input  wire [  3:0] pin_set,
    input  wire [ 15:0] unpin_mask,
    input  wire [ 47:0] slot_length,
    input  wire [ 11:0] slot_set,
    input  wire [ 11:0] slot_start,
    output wire [  1:0] sb_rd_valid,
    output wire [  3:0] sb_rd_slot,
    output wire [ 21:0] sb_rd_word,
    input  wire [  1:0] sb_rd_ready,
    input  wire [  1:0] sb_rd_data_valid,
    input  wire [255:0] sb_rd_data,

    // extrinsic input
    input  wire         replay_start,
    input  wire [  1:0] replay_slot,
    input  wire [  7:0] replay_tag,
    output wire         replay_end,
    input  wire [ 10:0] prior_entries,
    input  wire         prior_full,
    input  wire         prior_done,
    input  wire         prior_length_error,
    output wire [ 10:0] ring_base,
    output wire         ring_rd_en,
    output wire [  5:0] ring_rd_entry,
    input  wire [191:0] ring_rd_data,

    output wire       evt_llr_overflow,
    output wire [5:0] evt_llr_overflow_take,
    output wire       evt_replay_done,
    output wire       evt_llr_drop,
    output wire [7:0] evt_llr_drop_tag,
    output wire       evt_pool_exhausted,
    output wire [7:0] evt_pool_tag
);

  `include "wrc_defs.vh"

  localparam ENGINES = 4;
  localparam ENGINE_W = 2;
  localparam SETS = 16;
  localparam SET_W = 4;
  localparam TABLE_W = 1152;
  localparam SLOTS = 2;
  localparam INDEX_W = 8;
  localparam REL_W = 10;
  localparam CONTEXT_LINE = 1'b0;
  localparam [REL_W-1:0] ERASE_NONE = 10'd1023;

  // window loader
  wire                      alloc_ok;
  wire [         SET_W-1:0] alloc_set;
  wire                      alloc_valid;
  wire [         SET_W-1:0] alloc_take;
  wire [               1:0] alloc_zone;
  wire [               7:0] alloc_g1;
  wire [               7:0] alloc_g2;
  wire                      close_valid;
  wire [         SET_W-1:0] close_set;
  wire                      target_valid;
  wire [      ENGINE_W-1:0] target_engine;
  wire                      target_half;
  wire [       ENGINES-1:0] loading_mask;
  wire                      place_due;
  wire                      placing;
  wire [               8:0] place_beats;
  wire [               8:0] slot_reserve_beats;
  wire [         SLOTS-1:0] slot_release;
  wire [              17:0] slot_release_beats;
  wire [         SLOTS-1:0] slot_write;
  wire [         SLOTS-1:0] slot_open;
  wire [         SLOTS-1:0] slot_end;
  wire [         SLOTS-1:0] slot_commit;
  wire [         SLOTS-1:0] slot_ready;
  wire [         SLOTS-1:0] slot_cancel;
  wire [SLOTS*ENGINE_W-1:0] slot_engine;
  wire [         SLOTS-1:0] slot_half;
  wire [ SLOTS*INDEX_W-1:0] slot_index;
  wire [         SLOTS-1:0] slot_first;
  wire [   SLOTS*REL_W-1:0] slot_data_end;
  wire [   SLOTS*REL_W-1:0] slot_erase_from;
  wire [         SLOTS-1:0] slot_codeword_last;
  wire [         SLOTS-1:0] slot_abort;
  wire [              31:0] cmd_data;
  wire [               3:0] cmd_state;
  wire [              15:0] cmd_history;
  wire [         SET_W-1:0] cmd_set;
  wire [               7:0] cmd_tag;
  wire [               5:0] cmd_take;

  wrc_window_loader #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W),
      .SET_W   (SET_W)
  ) u_loader (
      .clk               (clk),
      .rst_n             (rst_n),
      .fr_valid          (fr_valid),
      .fr_data           (fr_data),
      .fr_sb             (fr_sb),
      .fr_desc           (fr_desc),
      .sector_take       (sector_take),
      .alloc_ok          (alloc_ok),
      .alloc_set         (alloc_set),
      .alloc_valid       (alloc_valid),
      .alloc_take        (alloc_take),
      .alloc_zone        (alloc_zone),
      .alloc_g1          (alloc_g1),
      .alloc_g2          (alloc_g2),
      .close_valid       (close_valid),
      .close_set         (close_set),
      .exhausted_valid   (evt_pool_exhausted),
      .exhausted_tag     (evt_pool_tag),
      .target_valid      (target_valid),
      .target_engine     (target_engine),
      .target_half       (target_half),
      .loading_mask      (loading_mask),
      .place_due         (place_due),
      .placing           (placing),
      .place_beats       (place_beats),
      .slot_write        (slot_write),
      .slot_open         (slot_open),
      .slot_end          (slot_end),
      .slot_commit       (slot_commit),
      .slot_ready        (slot_ready),
      .slot_cancel       (slot_cancel),
      .slot_engine       (slot_engine),
      .slot_half         (slot_half),
      .slot_index        (slot_index),
      .slot_first        (slot_first),
      .slot_data_end     (slot_data_end),
      .slot_erase_from   (slot_erase_from),
      .slot_reserve_beats(slot_reserve_beats),
      .slot_release      (slot_release),
      .slot_release_beats(slot_release_beats),
      .slot_codeword_last(slot_codeword_last),
      .slot_abort        (slot_abort),
      .cmd_data          (cmd_data),
      .cmd_state         (cmd_state),
      .cmd_history       (cmd_history),
      .cmd_set           (cmd_set),
      .cmd_tag           (cmd_tag),
      .cmd_take          (cmd_take)
  );

  // engine lanes
  wire [    2*ENGINES-1:0] half_busy;
  wire [      ENGINES-1:0] next_half;
  wire [      ENGINES-1:0] next_context;
  wire [      ENGINES-1:0] running;
  wire [    9*ENGINES-1:0] pairs_left;
  wire [      ENGINES-1:0] lane_fetch;
  wire [    3*ENGINES-1:0] lane_sub;
  wire [      ENGINES-1:0] lane_last;
  wire [      ENGINES-1:0] lane_started;
  wire [   32*ENGINES-1:0] lane_word;
  wire [   24*ENGINES-1:0] lane_prior;

  // replay dispatch
  wire                replay_open;
  wire [ENGINE_W-1:0] replay_open_engine;
  wire                replay_open_half;
  wire                replay_open_first;
  wire [         3:0] replay_open_state;
  wire [   SET_W-1:0] replay_open_set;
  wire [   REL_W-1:0] replay_open_data_end;
  wire                replay_open_codeword_last;
  wire                replay_open_length_error;
  wire [         7:0] replay_open_tag;
  wire [ ENGINES-1:0] replay_mask;
  wire [ ENGINES-1:0] replay_full;
  wire [ ENGINES-1:0] line_candidate;
  wire                replay_ready;
  wire [ENGINE_W-1:0] replay_ready_engine;
  wire                replay_ready_half;
  wire                replay_ready_first;
  wire [        15:0] replay_ready_history;

  wire [      ENGINES-1:0] start_request;
  wire [ENGINES*SET_W-1:0] start_set;
  wire [      ENGINES-1:0] start_grant;
  wire                     table_read;
  wire [        SET_W-1:0] table_set;
  wire [      TABLE_W-1:0] table_data;
  wire [         SETS-1:0] set_ready;
  wire [      ENGINES-1:0] window_start;
  wire [      ENGINES-1:0] pair_valid;
  wire [      ENGINES-1:0] pair_context;
  wire [   ENGINES*12-1:0] pair_llr;
  wire [    ENGINES*2-1:0] pair_dec;
  wire [    ENGINES*2-1:0] pair_erase;
  wire [    ENGINES*2-1:0] pair_emit;
  wire [      ENGINES-1:0] pair_window_end;
  wire [      ENGINES-1:0] pair_codeword_end;
  wire [      ENGINES-1:0] pair_abort;
  wire [      ENGINES-1:0] done_valid;
  wire [ENGINES*SET_W-1:0] done_set;

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_lane
      // the two open windows never share an engine
      wire [SLOTS-1:0] match;
      assign match[0] = (slot_engine[0+:ENGINE_W] == engine);
      assign match[1] = (slot_engine[ENGINE_W+:ENGINE_W] == engine);
      wire slot = !(match[0] & (slot_write[0] | slot_open[0] | slot_end[0] | slot_ready[0] |
                                slot_cancel[0]));
      wire line_open = slot_open[slot] & match[slot];
      wire line_end = slot_end[slot] & match[slot];
      wire line_ready = slot_ready[slot] & match[slot];
      wire replay_here = replay_open & (replay_open_engine == engine);
      wire replay_ready_here = replay_ready & (replay_ready_engine == engine);

      wrc_detector_bank_lane #(
          .SETS   (SETS),
          .SET_W  (SET_W),
          .TABLE_W(TABLE_W)
      ) u_lane (
          .clk              (clk),
          .rst_n            (rst_n),
          .wr_en            (slot_write[slot] & match[slot]),
          .wr_half          (slot_half[slot]),
          .wr_index         (slot ? slot_index[INDEX_W+:INDEX_W] : slot_index[0+:INDEX_W]),
          .wr_data          (cmd_data),
          .open_valid       (line_open | replay_here),
          .open_half        (replay_here ? replay_open_half : slot_half[slot]),
          .open_first       (replay_here ? replay_open_first : slot_first[slot]),
          .open_state       (replay_here ? replay_open_state : cmd_state),
          .open_history     (cmd_history),
          .open_set         (replay_here ? replay_open_set : cmd_set),
          .open_context     (replay_here),
          .end_valid        (line_end | replay_here),
          .end_half         (replay_here ? replay_open_half : slot_half[slot]),
          .end_data_end     (replay_here ? replay_open_data_end :
                             slot ? slot_data_end[REL_W+:REL_W] : slot_data_end[0+:REL_W]),
          .end_erase_from   (replay_here ? ERASE_NONE :
                             slot ? slot_erase_from[REL_W+:REL_W] : slot_erase_from[0+:REL_W]),
          .end_codeword_last(replay_here ? replay_open_codeword_last : slot_codeword_last[slot]),
          .end_abort        (replay_here ? replay_open_length_error : slot_abort[slot]),
          .ready_valid      (line_ready | replay_ready_here),
          .ready_half       (replay_ready_here ? replay_ready_half : slot_half[slot]),
          .ready_history_valid(replay_ready_here & replay_ready_first),
          .ready_history    (replay_ready_history),
          .cancel_valid     (slot_cancel[slot] & match[slot]),
          .cancel_half      (slot_half[slot]),
          .set_ready        (set_ready),
          .start_request    (start_request[engine]),
          .start_set        (start_set[engine*SET_W+:SET_W]),
          .start_grant      (start_grant[engine]),
          .table_data       (table_data),
          .half_busy        (half_busy[2*engine+:2]),
          .next_half        (next_half[engine]),
          .next_context     (next_context[engine]),
          .running          (running[engine]),
          .pairs_left       (pairs_left[9*engine+:9]),
          .replay_fetch     (lane_fetch[engine]),
          .replay_sub       (lane_sub[3*engine+:3]),
          .replay_last      (lane_last[engine]),
          .replay_word      (lane_word[32*engine+:32]),
          .replay_prior     (lane_prior[24*engine+:24]),
          .window_start     (window_start[engine]),
          .pair_valid       (pair_valid[engine]),
          .pair_context     (pair_context[engine]),
          .pair_llr         (pair_llr[engine*12+:12]),
          .pair_dec         (pair_dec[engine*2+:2]),
          .pair_erase       (pair_erase[engine*2+:2]),
          .pair_emit        (pair_emit[engine*2+:2]),
          .pair_window_end  (pair_window_end[engine]),
          .pair_codeword_end(pair_codeword_end[engine]),
          .pair_abort       (pair_abort[engine]),
          .done_valid       (done_valid[engine]),
          .done_set         (done_set[engine*SET_W+:SET_W])
      );
    end
  endgenerate

  // placement, reservations and window starts
  wire order_valid = |slot_commit;
  wire [     ENGINE_W-1:0] order_engine = slot_commit[0] ? slot_engine[0+:ENGINE_W] :
      slot_engine[ENGINE_W+:ENGINE_W];
  wire order_first = slot_commit[0] ? slot_first[0] : slot_first[1];
  wire open_any = |slot_open;
  wire [     ENGINE_W-1:0] open_engine = slot_open[0] ? slot_engine[0+:ENGINE_W] :
      slot_engine[ENGINE_W+:ENGINE_W];
  wire cancel_any = |slot_cancel;
  wire [1:0] drain_valid;
  wire [2*ENGINE_W-1:0] drain_engine;
  wire [ENGINES-1:0] line_pop;

  wrc_scheduler #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W),
      .SET_W   (SET_W)
  ) u_scheduler (
      .clk            (clk),
      .rst_n          (rst_n),
      .half_busy      (half_busy),
      .next_half      (next_half),
      .running        (running),
      .pairs_left     (pairs_left),
      .loading_mask   (loading_mask),
      .replay_mask    (replay_mask),
      .place_beats    (place_beats),
      .placing        (placing),
      .target_valid   (target_valid),
      .target_engine  (target_engine),
      .target_half    (target_half),
      .line_candidate (line_candidate),
      .reserve_valid  (open_any),
      .reserve_engine (open_engine),
      .reserve_beats  (slot_reserve_beats),
      .release_valid  (slot_release),
      .release_engine (slot_engine),
      .release_beats  (slot_release_beats),
      .line_pop       (line_pop),
      .replay_reserve_valid(replay_open),
      .replay_reserve_engine(replay_open_engine),
      .replay_drain_valid(drain_valid[1]),
      .replay_drain_engine(drain_engine[2*ENGINE_W-1:ENGINE_W]),
      .replay_full    (replay_full),
      .start_request  (start_request),
      .start_set      (start_set),
      .start_grant    (start_grant),
      .table_read     (table_read),
      .table_set      (table_set)
  );

  wrc_table_pool #(
      .ENGINES(ENGINES),
      .SETS   (SETS),
      .SET_W  (SET_W),
      .TABLE_W(TABLE_W)
  ) u_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .zone_np_p1      (zone_np_p1),
      .zone_np_p2      (zone_np_p2),
      .zone_np_var     (zone_np_var),
      .alloc_ok        (alloc_ok),
      .alloc_set       (alloc_set),
      .take_valid      (alloc_valid),
      .take_set        (alloc_take),
      .take_zone       (alloc_zone),
      .take_g1         (alloc_g1),
      .take_g2         (alloc_g2),
      .close_valid     (close_valid),
      .close_set       (close_set),
      .pin_valid       (pin_valid),
      .pin_set         (pin_set),
      .unpin_mask      (unpin_mask),
      .ref_add_valid   (open_any),
      .ref_add_set     (cmd_set),
      .ref_cancel_valid(cancel_any),
      .ref_cancel_set  (cmd_set),
      .ref_done_valid  (done_valid),
      .ref_done_set    (done_set),
      .set_ready       (set_ready),
      .start_grant     (start_grant),
      .start_set       (start_set),
      .table_read      (table_read),
      .table_set       (table_set),
      .table_data      (table_data)
  );

  // in-order reassembly
  wire        line_valid;
  wire [23:0] line_llr;
  wire [ 3:0] line_erase;
  wire [ 3:0] line_keep;
  wire        line_first;
  wire        line_last;
  wire        line_abort;
  wire [ 7:0] line_tag;
  wire [ 5:0] line_take;

  // replay beats
  wire        replay_ready_out;
  wire        replay_valid;
  wire [23:0] replay_llr;
  wire [ 3:0] replay_erase;
  wire [ 3:0] replay_keep;
  wire        replay_last;
  wire        replay_abort;
  wire [ 7:0] replay_beat_tag;

  wrc_reassembler #(
      .ENGINES    (ENGINES),
      .ENGINE_W   (ENGINE_W),
      .ORDER_DEPTH(16)
  ) u_reassembler (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_window_start     (window_start),
      .s_pair_valid       (pair_valid),
      .s_pair_context     (pair_context),
      .s_pair_llr         (pair_llr),
      .s_pair_dec         (pair_dec),
      .s_pair_erase       (pair_erase),
      .s_pair_emit        (pair_emit),
      .s_pair_window_end  (pair_window_end),
      .s_pair_codeword_end(pair_codeword_end),
      .s_pair_abort       (pair_abort),
      .s_order_valid      (order_valid),
      .s_order_context    (CONTEXT_LINE),
      .s_order_engine     (order_engine),
      .s_order_first      (order_first),
      .s_order_tag        (cmd_tag),
      .s_order_take       (cmd_take),
      .s_replay_order_valid (replay_open),
      .s_replay_order_engine(replay_open_engine),
      .s_replay_order_first (replay_open_first),
      .s_replay_order_tag   (replay_open_tag),
      .drain_valid        (drain_valid),
      .drain_engine       (drain_engine),
      .line_pop           (line_pop),
      .m_line_valid       (line_valid),
      .m_line_llr         (line_llr),
      .m_line_erase       (line_erase),
      .m_line_keep        (line_keep),
      .m_line_first       (line_first),
      .m_line_last        (line_last),
      .m_line_abort       (line_abort),
      .m_line_tag         (line_tag),
      .m_line_take        (line_take),
      .m_dec_valid        (ns_valid),
      .m_dec_bits         (ns_dec),
      .m_dec_keep         (ns_keep),
      .m_dec_first        (ns_first),
      .m_dec_last         (ns_last),
      .m_dec_tag          (ns_tag),
      .m_replay_valid     (replay_valid),
      .m_replay_ready     (replay_ready_out),
      .m_replay_llr       (replay_llr),
      .m_replay_erase     (replay_erase),
      .m_replay_keep      (replay_keep),
      .m_replay_last      (replay_last),
      .m_replay_abort     (replay_abort),
      .m_replay_tag       (replay_beat_tag)
  );

  wrc_llr_out u_llr_out (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_beat_valid     (line_valid),
      .s_beat_llr       (line_llr),
      .s_beat_erase     (line_erase),
      .s_beat_keep      (line_keep),
      .s_beat_first     (line_first),
      .s_beat_last      (line_last),
      .s_beat_abort     (line_abort),
      .s_beat_tag       (line_tag),
      .s_beat_take      (line_take),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata (m_axis_llr_tdata),
      .m_axis_llr_tkeep (m_axis_llr_tkeep),
      .m_axis_llr_tlast (m_axis_llr_tlast),
      .m_axis_llr_tuser (m_axis_llr_tuser),
      .evt_llr_overflow (evt_llr_overflow),
      .evt_llr_overflow_take(evt_llr_overflow_take),
      .evt_llr_drop     (evt_llr_drop),
      .evt_llr_drop_tag (evt_llr_drop_tag)
  );

  // replay output
  wrc_llr_out_replay u_llr_out_replay (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_beat_valid       (replay_valid),
      .s_beat_ready       (replay_ready_out),
      .s_beat_llr         (replay_llr),
      .s_beat_erase       (replay_erase),
      .s_beat_keep        (replay_keep),
      .s_beat_last        (replay_last),
      .s_beat_length_error(replay_abort),
      .s_beat_tag         (replay_beat_tag),
      .m_axis_rllr_tvalid (m_axis_rllr_tvalid),
      .m_axis_rllr_tready (m_axis_rllr_tready),
      .m_axis_rllr_tdata  (m_axis_rllr_tdata),
      .m_axis_rllr_tkeep  (m_axis_rllr_tkeep),
      .m_axis_rllr_tlast  (m_axis_rllr_tlast),
      .m_axis_rllr_tuser  (m_axis_rllr_tuser),
      .evt_replay_done    (evt_replay_done)
  );

  // replay windows
  assign lane_started = start_grant & next_context;

  wrc_detector_bank_replay #(
      .ENGINES (ENGINES),
      .ENGINE_W(ENGINE_W),
      .SET_W   (SET_W)
  ) u_replay (
      .clk               (clk),
      .rst_n             (rst_n),
      .replay_start      (replay_start),
      .replay_slot       (replay_slot),
      .replay_tag        (replay_tag),
      .slot_length       (slot_length),
      .slot_set          (slot_set),
      .slot_start        (slot_start),
      .replay_end        (replay_end),
      .prior_entries     (prior_entries),
      .prior_full        (prior_full),
      .prior_done        (prior_done),
      .prior_length_error(prior_length_error),
      .ring_base         (ring_base),
      .ring_rd_en        (ring_rd_en),
      .ring_rd_entry     (ring_rd_entry),
      .ring_rd_data      (ring_rd_data),
      .half_busy         (half_busy),
      .running           (running),
      .next_half         (next_half),
      .loading_mask      (loading_mask),
      .place_due         (place_due),
      .line_candidate    (line_candidate),
      .replay_full       (replay_full),
      .open_valid        (replay_open),
      .open_engine       (replay_open_engine),
      .open_half         (replay_open_half),
      .open_first        (replay_open_first),
      .open_state        (replay_open_state),
      .open_set          (replay_open_set),
      .open_data_end     (replay_open_data_end),
      .open_codeword_last(replay_open_codeword_last),
      .open_length_error (replay_open_length_error),
      .open_tag          (replay_open_tag),
      .replay_mask       (replay_mask),
      .ready_valid       (replay_ready),
      .ready_engine      (replay_ready_engine),
      .ready_half        (replay_ready_half),
      .ready_first       (replay_ready_first),
      .ready_history     (replay_ready_history),
      .lane_fetch        (lane_fetch),
      .lane_sub          (lane_sub),
      .lane_last         (lane_last),
      .lane_started      (lane_started),
      .lane_word         (lane_word),
      .lane_prior        (lane_prior),
      .rd_valid          (sb_rd_valid),
      .rd_slot           (sb_rd_slot),
      .rd_word           (sb_rd_word),
      .rd_ready          (sb_rd_ready),
      .rd_data_valid     (sb_rd_data_valid),
      .rd_data           (sb_rd_data)
  );

  // line space is returned beat by beat, so the line drains are not read
  wire unused_ok;
  assign unused_ok = &{1'b0, drain_valid[0], drain_engine[ENGINE_W-1:0]};

  // table set of each sector for its slot
  assign snap_valid = alloc_valid | evt_pool_exhausted;
  assign snap_ok = alloc_valid;
  assign snap_set = alloc_take;

endmodule
