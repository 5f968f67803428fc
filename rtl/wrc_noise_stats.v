module wrc_noise_stats (
    input wire clk,
    input wire rst_n,

    // framer stream
    input wire        fr_valid,
    // only the history lanes are taken here, the samples come from the buffer
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] fr_data,
    /* verilator lint_on UNUSEDSIGNAL */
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

    // sector starts at the front end
    input wire       sos_pulse,
    input wire [2:0] sos_seq,

    // zone fields and settings
    input wire [319:0] zone_np_p1,
    input wire [319:0] zone_np_p2,
    input wire [223:0] zone_np_var,
    input wire [ 11:0] zone_ns_fine_step,
    input wire [ 11:0] zone_ns_coarse_step,
    input wire [  3:0] zone_ns_coarse,
    input wire [ 11:0] zone_ns_epoch,
    input wire         cfg_ns_freeze,
    input wire [  3:0] cfg_ns_var_shift,
    input wire [  3:0] cfg_ns_snr_margin,

    // sample buffer read-back
    output wire         rb_valid,
    input  wire         rb_ready,
    output wire [  1:0] rb_slot,
    output wire [ 10:0] rb_word,
    input  wire         rb_data_valid,
    input  wire [255:0] rb_data,
    input  wire [  1:0] wr_slot,

    // write-back record
    output wire        wb_valid,
    output wire [ 2:0] wb_seq,
    output wire [79:0] wb_p1,
    output wire [79:0] wb_p2,
    output wire [55:0] wb_var,

    // status
    output wire         stat_valid,
    output wire [  2:0] stat_seq,
    output wire [  1:0] stat_zone,
    output wire [ 15:0] stat_snr,
    output wire [ 16:0] stat_bits,
    output wire [191:0] stat_mse,
    output wire         evt_done,
    output wire         evt_discard,
    output wire         evt_withheld,
    output wire         evt_reused
);

  // only some of the shared definitions are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wrc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ENTRIES = 32;
  localparam ENTRY_W = 5;
  localparam BEAT_W = 14;
  localparam SLOTS = 3;
  localparam SLOT_W = 2;
  localparam TAKES_W = 3;
  localparam LINE_W = 256;
  localparam LINE_INDEX_W = 11;
  localparam WORD_COUNT_W = 14;
  localparam GROUP_W = 3;
  localparam STAGE_LINES = 4;
  localparam STAGE_W = 2;
  localparam COEF_W = 80;
  localparam VAR_W = 56;
  localparam DESC_W = 252;
  localparam HISTORY_W = 16;
  localparam MARGIN_W = 4;
  localparam STEP_W = 3;
  localparam EPOCH_W = 3;
  localparam BOUND_W = 27;

  localparam [31:0] COEF_STRIDE = COEF_W;
  localparam [31:0] VAR_STRIDE = VAR_W;
  localparam [31:0] STEP_STRIDE = STEP_W;
  localparam [31:0] EPOCH_STRIDE = EPOCH_W;

  // sector capture from the framer stream
  wire                    word_sos = fr_valid && fr_sb[WRC_SB_SOS];
  wire                    word_head = fr_valid && fr_sb[WRC_SB_HEAD];
  wire                    word_cws = fr_valid && fr_sb[WRC_SB_CWS];
  wire                    word_cwe = fr_valid && fr_sb[WRC_SB_CWE];
  wire                    word_eos = fr_valid && fr_sb[WRC_SB_EOS];
  wire                    word_abort = fr_sb[WRC_SB_ABORT];
  wire [  WRC_ZONE_W-1:0] word_zone = fr_sb[WRC_SB_ZONE_LSB+:WRC_ZONE_W];

  reg                     drop_reg;
  reg                     taken_reg;
  reg  [      COEF_W-1:0] stage_p1_reg;
  reg  [      COEF_W-1:0] stage_p2_reg;
  reg  [       VAR_W-1:0] stage_var_reg;
  reg  [             7:0] stage_g1_reg;
  reg  [             7:0] stage_g2_reg;
  reg  [             3:0] stage_state_reg;
  reg  [   HISTORY_W-1:0] stage_history_reg;
  reg  [             2:0] stage_seq_reg;
  reg                     stage_freeze_reg;
  reg  [             2:0] stage_step_reg;
  reg  [             3:0] stage_shift_reg;
  reg  [  WRC_ZONE_W-1:0] stage_zone_reg;
  reg  [    MARGIN_W-1:0] stage_margin_reg;
  reg  [     EPOCH_W-1:0] stage_epoch_reg;

  // queue of taken sectors
  reg  [       ENTRY_W:0] write_entry_reg;
  reg  [       ENTRY_W:0] beat_entry_reg;
  // read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [       ENTRY_W:0] free_entry_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [      SLOT_W-1:0] entry_slot_reg                                   [0:ENTRIES-1];
  reg  [     TAKES_W-1:0] entry_takes_reg                                  [0:ENTRIES-1];
  reg                     entry_cwe_reg                                    [0:ENTRIES-1];
  reg  [LINE_INDEX_W-1:0] entry_last_reg                                   [0:ENTRIES-1];
  reg                     entry_lost_reg                                   [0:ENTRIES-1];
  reg  [             2:0] entry_seq_reg                                    [0:ENTRIES-1];
  reg                     entry_freeze_reg                                 [0:ENTRIES-1];
  reg  [             2:0] entry_step_reg                                   [0:ENTRIES-1];
  reg  [             3:0] entry_shift_reg                                  [0:ENTRIES-1];
  reg                     entry_abort_reg                                  [0:ENTRIES-1];
  reg  [  WRC_ZONE_W-1:0] entry_zone_reg                                   [0:ENTRIES-1];
  reg  [    MARGIN_W-1:0] entry_margin_reg                                 [0:ENTRIES-1];
  reg  [     EPOCH_W-1:0] entry_epoch_reg                                  [0:ENTRIES-1];
  reg                     entry_reused_reg                                 [0:ENTRIES-1];

  wire                    take = word_cws && !drop_reg;
  wire [     ENTRY_W-1:0] take_entry = write_entry_reg[ENTRY_W-1:0];
  wire [     ENTRY_W-1:0] last_entry = write_entry_reg[ENTRY_W-1:0] - 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      drop_reg        <= 1'b0;
      taken_reg       <= 1'b0;
      write_entry_reg <= {(ENTRY_W + 1) {1'b0}};
    end else begin
      if (word_sos) begin
        drop_reg  <= evt_pool_exhausted;
        taken_reg <= 1'b0;
      end else if (evt_pool_exhausted && !taken_reg) begin
        drop_reg <= 1'b1;
      end
      if (take) begin
        taken_reg       <= 1'b1;
        write_entry_reg <= write_entry_reg + 1'b1;
      end
    end
  end

  // a sector start that takes the seq of a queued sector makes its record stale
  always @(posedge clk) begin : p_reused
    integer entry;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      if (take && (take_entry == entry[ENTRY_W-1:0])) begin
        entry_reused_reg[entry] <= sos_pulse && (sos_seq == stage_seq_reg);
      end else if (sos_pulse && (sos_seq == entry_seq_reg[entry])) begin
        entry_reused_reg[entry] <= 1'b1;
      end
    end
  end

  // lines of the sector being written, as the sample buffer gathers them
  reg open_reg;
  reg [WORD_COUNT_W-1:0] word_count_reg;

  wire [WORD_COUNT_W-1:0] word_index = word_sos ? {WORD_COUNT_W{1'b0}} : word_count_reg;
  wire [LINE_INDEX_W-1:0] word_line = word_index[GROUP_W+:LINE_INDEX_W];
  wire in_sector = word_sos || (fr_valid && open_reg);
  wire line_done = in_sector && ((word_index[GROUP_W-1:0] == {GROUP_W{1'b1}}) || word_eos);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg       <= 1'b0;
      word_count_reg <= {WORD_COUNT_W{1'b0}};
    end else if (in_sector) begin
      open_reg       <= !word_eos;
      word_count_reg <= word_index + 1'b1;
    end
  end

  // owner and progress of each slot, a cycle behind the framer stream like the buffer's writes
  reg                        sos_seen_reg;
  reg                        line_event_reg;
  reg     [LINE_INDEX_W-1:0] line_count_reg;
  reg     [      SLOT_W-1:0] current_slot_reg;
  reg     [     TAKES_W-1:0] slot_takes_reg   [0:SLOTS-1];
  reg     [LINE_INDEX_W-1:0] slot_lines_reg   [0:SLOTS-1];

  integer                    slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      sos_seen_reg     <= 1'b0;
      line_event_reg   <= 1'b0;
      line_count_reg   <= {LINE_INDEX_W{1'b0}};
      current_slot_reg <= {SLOT_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_takes_reg[slot] <= {TAKES_W{1'b0}};
        slot_lines_reg[slot] <= {LINE_INDEX_W{1'b0}};
      end
    end else begin
      sos_seen_reg   <= word_sos;
      line_event_reg <= line_done;
      line_count_reg <= word_eos ? {LINE_INDEX_W{1'b1}} : word_line + 1'b1;
      if (sos_seen_reg) begin
        current_slot_reg        <= wr_slot;
        slot_takes_reg[wr_slot] <= slot_takes_reg[wr_slot] + 1'b1;
        slot_lines_reg[wr_slot] <= {LINE_INDEX_W{1'b0}};
      end else if (line_event_reg) begin
        slot_lines_reg[current_slot_reg] <= line_count_reg;
      end
    end
  end

  // sector start, fields of the word
  always @(posedge clk) begin
    if (word_sos) begin
      stage_g1_reg <= fr_desc[WRC_DESC_G1_LSB+:WRC_TARGET_W];
      stage_g2_reg <= fr_desc[WRC_DESC_G2_LSB+:WRC_TARGET_W];
      stage_state_reg <= fr_desc[WRC_DESC_STATE_LSB+:WRC_STATE_W];
      stage_seq_reg <= fr_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W];
      stage_zone_reg <= word_zone;
    end
  end

  // the register fields are committed two cycles after the sos word, in the cycle in which the
  // detector bank takes its table set, so that a record landing in between reaches both
  reg commit_reg;
  wire [31:0] commit_index = {{(32 - WRC_ZONE_W) {1'b0}}, stage_zone_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      commit_reg <= 1'b0;
    end else begin
      commit_reg <= sos_seen_reg;
    end
  end

  always @(posedge clk) begin
    if (commit_reg) begin
      stage_p1_reg <= zone_np_p1[commit_index*COEF_STRIDE+:COEF_W];
      stage_p2_reg <= zone_np_p2[commit_index*COEF_STRIDE+:COEF_W];
      stage_var_reg <= zone_np_var[commit_index*VAR_STRIDE+:VAR_W];
      stage_freeze_reg <= cfg_ns_freeze;
      stage_step_reg <= zone_ns_coarse[stage_zone_reg] ?
          zone_ns_coarse_step[commit_index*STEP_STRIDE+:STEP_W] :
          zone_ns_fine_step[commit_index*STEP_STRIDE+:STEP_W];
      stage_epoch_reg <= zone_ns_epoch[commit_index*EPOCH_STRIDE+:EPOCH_W];
      stage_shift_reg <= cfg_ns_var_shift;
      stage_margin_reg <= cfg_ns_snr_margin;
    end
  end

  always @(posedge clk) begin
    if (word_head && !word_cws) begin
      stage_history_reg <= fr_data[31:16];
    end
  end

  always @(posedge clk) begin
    if (take) begin
      entry_slot_reg[take_entry]   <= current_slot_reg;
      entry_takes_reg[take_entry]  <= slot_takes_reg[current_slot_reg];
      entry_seq_reg[take_entry]    <= stage_seq_reg;
      entry_freeze_reg[take_entry] <= stage_freeze_reg;
      entry_step_reg[take_entry]   <= stage_step_reg;
      entry_shift_reg[take_entry]  <= stage_shift_reg;
      entry_abort_reg[take_entry]  <= word_eos && word_abort;
      entry_zone_reg[take_entry]   <= stage_zone_reg;
      entry_margin_reg[take_entry] <= stage_margin_reg;
      entry_epoch_reg[take_entry]  <= stage_epoch_reg;
    end else if (word_eos && taken_reg) begin
      entry_abort_reg[last_entry] <= word_abort;
    end
    if (word_cwe && (take || taken_reg)) begin
      entry_cwe_reg[take?take_entry : last_entry]  <= 1'b1;
      entry_last_reg[take?take_entry : last_entry] <= word_line;
    end else if (take) begin
      entry_cwe_reg[take_entry] <= 1'b0;
    end
  end

  // read-back of the codeword lines, in queue order and ahead of the decisions
  reg [ENTRY_W:0] fetch_entry_reg;
  reg [LINE_INDEX_W-1:0] fetch_line_reg;
  reg rb_valid_reg;
  reg [SLOT_W-1:0] rb_slot_reg;
  reg [LINE_INDEX_W-1:0] rb_word_reg;
  reg [STAGE_W:0] reserved_reg;

  wire [ENTRY_W-1:0] fetch_entry = fetch_entry_reg[ENTRY_W-1:0];
  wire [SLOT_W-1:0] fetch_slot = entry_slot_reg[fetch_entry];
  wire fetch_pending = (fetch_entry_reg != write_entry_reg);
  wire fetch_owner = (slot_takes_reg[fetch_slot] == entry_takes_reg[fetch_entry]);
  wire fetch_written = !fetch_owner || (slot_lines_reg[fetch_slot] > fetch_line_reg);
  wire fetch_end = entry_cwe_reg[fetch_entry] && (fetch_line_reg > entry_last_reg[fetch_entry]);
  wire fetch_room = (reserved_reg < STAGE_LINES[STAGE_W:0]);
  wire fetch_issue = fetch_pending && !fetch_end && fetch_written && fetch_room &&
      (!rb_valid_reg || rb_ready);
  wire fetch_next = fetch_pending && fetch_end;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_entry_reg <= {(ENTRY_W + 1) {1'b0}};
      fetch_line_reg  <= {{(LINE_INDEX_W - 1) {1'b0}}, 1'b1};
      rb_valid_reg    <= 1'b0;
      rb_slot_reg     <= {SLOT_W{1'b0}};
      rb_word_reg     <= {LINE_INDEX_W{1'b0}};
    end else begin
      if (fetch_issue) begin
        rb_valid_reg   <= 1'b1;
        rb_slot_reg    <= fetch_slot;
        rb_word_reg    <= fetch_line_reg;
        fetch_line_reg <= fetch_line_reg + 1'b1;
      end else if (rb_ready) begin
        rb_valid_reg <= 1'b0;
      end
      if (fetch_next) begin
        fetch_entry_reg <= fetch_entry_reg + 1'b1;
        fetch_line_reg  <= {{(LINE_INDEX_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign rb_valid = rb_valid_reg;
  assign rb_slot  = rb_slot_reg;
  assign rb_word  = rb_word_reg;

  // staging lines, filled in request order
  reg [LINE_W-1:0] stage_line_reg[0:STAGE_LINES-1];
  reg [STAGE_W-1:0] stage_write_reg;
  reg [STAGE_W-1:0] stage_read_reg;

  wire [BEAT_W-1:0] beat_index;
  wire [ENTRY_W-1:0] beat_entry = beat_entry_reg[ENTRY_W-1:0];
  wire stage_pop = ns_valid && (ns_last || (beat_index[GROUP_W-1:0] == {GROUP_W{1'b1}}));
  wire [LINE_W-1:0] stage_head = stage_line_reg[stage_read_reg];

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_write_reg <= {STAGE_W{1'b0}};
      stage_read_reg  <= {STAGE_W{1'b0}};
      reserved_reg    <= {(STAGE_W + 1) {1'b0}};
    end else begin
      if (rb_data_valid) begin
        stage_write_reg <= stage_write_reg + 1'b1;
      end
      if (stage_pop) begin
        stage_read_reg <= stage_read_reg + 1'b1;
      end
      reserved_reg <= reserved_reg + {{STAGE_W{1'b0}}, fetch_issue} - {{STAGE_W{1'b0}}, stage_pop};
    end
  end

  always @(posedge clk) begin
    if (rb_data_valid) begin
      stage_line_reg[stage_write_reg] <= rb_data;
    end
  end

  wire [DESC_W-1:0] desc_data;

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

  reg                    n1_valid_reg;
  reg                    n1_first_reg;
  reg                    n1_last_reg;
  reg                    n1_block_first_reg;
  reg                    n1_block_end_reg;
  reg                    n1_block_low_reg;
  reg                    n1_block_zero_reg;
  reg                    n1_parity_reg;
  reg [     ENTRY_W-1:0] n1_entry_reg;
  reg [             3:0] n1_dec_reg;
  reg [             3:0] n1_keep_reg;
  reg [            31:0] n1_samples_reg;
  reg [      SLOT_W-1:0] n1_slot_reg;
  reg [     TAKES_W-1:0] n1_takes_reg;
  reg [LINE_INDEX_W-1:0] n1_line_reg;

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
    n1_samples_reg     <= stage_head[{beat_index[GROUP_W-1:0], 5'd0}+:32];
    n1_slot_reg        <= entry_slot_reg[beat_entry];
    n1_takes_reg       <= entry_takes_reg[beat_entry];
    n1_line_reg        <= beat_index[GROUP_W+:LINE_INDEX_W] + 1'b1;
  end

  // a later sector in the same slot that has passed the beat's line overwrote it (N1)
  wire [TAKES_W-1:0] n1_retaken = slot_takes_reg[n1_slot_reg] - n1_takes_reg;
  wire n1_lost = (n1_retaken > {{(TAKES_W - 1) {1'b0}}, 1'b1}) ||
      ((n1_retaken != {TAKES_W{1'b0}}) && (slot_lines_reg[n1_slot_reg] > n1_line_reg));

  always @(posedge clk) begin
    if (take) begin
      entry_lost_reg[take_entry] <= 1'b0;
    end
    if (n1_valid_reg && n1_lost) begin
      entry_lost_reg[n1_entry_reg] <= 1'b1;
    end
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
      .in_samples    (n1_samples_reg),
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
  wire               report_reused;
  wire [ENTRY_W-1:0] bound_entry;
  wire               report_check;
  wire [BOUND_W-1:0] report_bound;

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
      .report_abort (entry_abort_reg[report_entry] || entry_lost_reg[report_entry]),
      .report_freeze(entry_freeze_reg[report_entry]),
      .report_seq   (entry_seq_reg[report_entry]),
      .report_reused(report_reused),
      .bound_entry  (bound_entry),
      .report_check (report_check),
      .report_bound (report_bound),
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
      .evt_discard  (evt_discard),
      .evt_withheld (evt_withheld),
      .evt_reused   (evt_reused)
  );

  // a start in the report cycle counts too, one in the cycle of the record is the register block's
  assign report_reused = entry_reused_reg[report_entry] ||
      (sos_pulse && (sos_seq == entry_seq_reg[report_entry]));

  always @(posedge clk) begin
    if (!rst_n) begin
      free_entry_reg <= {(ENTRY_W + 1) {1'b0}};
    end else if (report_now) begin
      free_entry_reg <= free_entry_reg + 1'b1;
    end
  end

  // running snr estimate of each zone
  wrc_noise_stats_estimate #(
      .BOUND_W(BOUND_W)
  ) u_estimate (
      .clk         (clk),
      .rst_n       (rst_n),
      .bound_zone  (entry_zone_reg[bound_entry]),
      .bound_margin(entry_margin_reg[bound_entry]),
      .bound_epoch (entry_epoch_reg[bound_entry]),
      .report_now  (report_now),
      .report_zone (entry_zone_reg[report_entry]),
      .report_epoch(entry_epoch_reg[report_entry]),
      .stat_valid  (stat_valid),
      .stat_snr    (stat_snr),
      .stat_bits   (stat_bits),
      .report_check(report_check),
      .report_bound(report_bound),
      .stat_zone   (stat_zone)
  );

endmodule
