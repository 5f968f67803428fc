module wrc_aligner #(
    parameter CAP = 256
) (
    input wire clk,
    input wire rst_n,

    // equalized groups
    input wire        eq_valid,
    input wire [ 2:0] eq_count,
    input wire [39:0] eq_data,
    input wire [ 4:0] eq_dec,
    input wire [21:0] eq_sb,
    // only the target bits of the descriptor are set before the framer
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [35:0] eq_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // packed words
    output wire        al_valid,
    output wire [31:0] al_data,
    output wire [ 3:0] al_dec,
    output wire [21:0] al_sb,
    output wire [35:0] al_desc,

    input wire [7:0] cfg_al_skip,

    output wire evt_overflow
);

  // only some of the shared definitions are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wrc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = 8;
  localparam BANK_W = 3;
  localparam ROWS = CAP / BANKS;
  localparam ROW_W = $clog2(ROWS);
  localparam WORDS = CAP / WRC_LANES;
  localparam WORD_W = $clog2(WORDS);
  localparam PTR_W = $clog2(CAP) + 1;
  localparam RD_PTR_W = WORD_W + 1;
  localparam ENTRY_W = WRC_TR_W + 1;
  localparam [31:0] ENTRY_STRIDE = ENTRY_W;
  localparam FIELDS_W = WRC_SEQ_W + WRC_ZONE_W + WRC_TAG_W;
  localparam POS_W = 9;
  localparam FLUSH_W = 4;
  localparam WRITE_MAX = 8;
  localparam WRITE_W = 4;
  localparam TARGET_PAIR_W = 2 * WRC_TARGET_W;
  localparam SEQS = 1 << WRC_SEQ_W;

  localparam [FLUSH_W-1:0] FLUSH_SAMPLES = 12;
  localparam [PTR_W-1:0] WORD_ENTRIES = WRC_LANES;
  localparam [7:0] SKIP_MIN = 5;
  localparam [PTR_W-1:0] WRITE_LIMIT = CAP - WRITE_MAX;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_ACTIVE = 2'd1;
  localparam [1:0] STATE_FLUSH = 2'd2;

  integer                    j;
  integer                    d;

  // input register
  reg                        in_valid_reg;
  reg     [ WRC_COUNT_W-1:0] in_count_reg;
  reg     [            39:0] in_data_reg;
  reg     [WRC_TR_LANES-1:0] in_dec_reg;
  reg     [    WRC_SB_W-1:0] in_sb_reg;
  reg     [TARGET_PAIR_W-1:0] in_target_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= eq_valid;
    end
  end

  always @(posedge clk) begin
    in_count_reg  <= eq_count;
    in_data_reg   <= eq_data;
    in_dec_reg    <= eq_dec;
    in_sb_reg     <= eq_sb;
    in_target_reg <= eq_desc[0+:TARGET_PAIR_W];
  end

  // sample selection
  reg  [        1:0] state_reg;
  reg  [  POS_W-1:0] pos_reg;
  reg  [FLUSH_W-1:0] flush_left_reg;
  reg  [        1:0] state_next;
  reg  [  POS_W-1:0] pos_next;
  reg  [FLUSH_W-1:0] flush_left_next;

  reg  [        2:0] take_first;
  reg  [        2:0] take_count;
  reg                take_close;
  reg                take_start;

  wire [        7:0] skip;
  wire [    POS_W:0] pos_sum;
  wire [    POS_W:0] skip_wide;
  wire [        2:0] past_skip;
  wire [        2:0] skip_left;
  wire               in_sos;
  wire               in_eos;

  assign skip      = (cfg_al_skip < SKIP_MIN) ? SKIP_MIN : cfg_al_skip;
  assign skip_wide = {{(POS_W + 1 - 8) {1'b0}}, skip};
  assign pos_sum   = {1'b0, pos_reg} + {{(POS_W + 1 - WRC_COUNT_W) {1'b0}}, in_count_reg};
  assign past_skip = pos_sum[2:0] - skip[2:0];
  assign skip_left = skip[2:0] - pos_reg[2:0];
  assign in_sos    = in_sb_reg[WRC_SB_SOS];
  assign in_eos    = in_sb_reg[WRC_SB_EOS];

  always @(*) begin
    state_next      = state_reg;
    pos_next        = pos_reg;
    flush_left_next = flush_left_reg;
    take_first      = 3'd0;
    take_count      = 3'd0;
    take_close      = 1'b0;
    take_start      = 1'b0;
    if (in_valid_reg) begin
      if (in_sos) begin
        take_close = state_reg != STATE_IDLE;
        take_start = 1'b1;
        state_next = STATE_ACTIVE;
        pos_next   = {{(POS_W - WRC_COUNT_W) {1'b0}}, in_count_reg};
      end else if (in_eos && state_reg == STATE_ACTIVE) begin
        if ({1'b0, pos_reg} <= skip_wide) begin
          take_close = 1'b1;
          state_next = STATE_IDLE;
        end else begin
          take_count      = in_count_reg;
          state_next      = STATE_FLUSH;
          flush_left_next = FLUSH_SAMPLES - {1'b0, in_count_reg};
        end
      end else if (state_reg == STATE_FLUSH) begin
        if ({1'b0, in_count_reg} >= flush_left_reg) begin
          take_count = flush_left_reg[2:0];
          take_close = 1'b1;
          state_next = STATE_IDLE;
        end else begin
          take_count      = in_count_reg;
          flush_left_next = flush_left_reg - {1'b0, in_count_reg};
        end
      end else if (state_reg == STATE_ACTIVE) begin
        if ({1'b0, pos_reg} >= skip_wide) begin
          take_count = in_count_reg;
        end else if (pos_sum > skip_wide) begin
          take_first = skip_left;
          take_count = past_skip;
        end
        pos_next = pos_sum[POS_W] ? {POS_W{1'b1}} : pos_sum[POS_W-1:0];
      end
    end
  end

  // the counter saturates well above the largest skip
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= STATE_IDLE;
      pos_reg        <= {POS_W{1'b0}};
      flush_left_reg <= {FLUSH_W{1'b0}};
    end else begin
      state_reg      <= state_next;
      pos_reg        <= pos_next;
      flush_left_reg <= flush_left_next;
    end
  end

  // compacted samples
  reg [WRC_TR_LANES*ENTRY_W-1:0] take_entries;
  reg [             ENTRY_W-1:0] lane_entry   [0:WRC_TR_LANES-1];

  always @(*) begin
    for (j = 0; j < WRC_TR_LANES; j = j + 1) begin
      lane_entry[j] = {in_dec_reg[j], in_data_reg[j*WRC_TR_W+:WRC_TR_W]};
    end
    take_entries = {(WRC_TR_LANES * ENTRY_W) {1'b0}};
    for (j = 0; j < WRC_TR_LANES; j = j + 1) begin
      for (d = 0; d < WRC_TR_LANES - j; d = d + 1) begin
        if (take_first == d[2:0]) begin
          take_entries[j*ENTRY_W+:ENTRY_W] = lane_entry[j+d];
        end
      end
    end
  end

  reg [                     2:0] sel_count_reg;
  reg                            sel_close_reg;
  reg                            sel_start_reg;
  reg [WRC_TR_LANES*ENTRY_W-1:0] sel_entries_reg;
  reg [            FIELDS_W-1:0] sel_fields_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sel_count_reg <= 3'd0;
      sel_close_reg <= 1'b0;
      sel_start_reg <= 1'b0;
    end else begin
      sel_count_reg <= take_count;
      sel_close_reg <= take_close;
      sel_start_reg <= take_start;
    end
  end

  always @(posedge clk) begin
    sel_entries_reg <= take_entries;
    sel_fields_reg  <= in_sb_reg[WRC_SB_SEQ_LSB+:FIELDS_W];
  end

  // ring pointers
  reg  [   PTR_W-1:0] write_ptr_reg;
  reg  [RD_PTR_W-1:0] read_ptr_reg;
  reg  [FIELDS_W-1:0] write_fields_reg;
  reg                 write_started_reg;
  reg                 overflow_reg;
  reg  [   PTR_W-1:0] occupancy_reg;

  wire [   PTR_W-1:0] occupancy;
  reg  [         5:0] fits_by_count;
  wire                ordinary;
  wire                fits;
  wire                write_now;
  wire                drop_now;
  wire [         1:0] after_samples;
  wire [   PTR_W-1:0] write_wide;
  reg  [ WRITE_W-1:0] pad_count;
  wire [ WRITE_W-1:0] write_count;
  wire                read_now;

  assign occupancy     = occupancy_reg;
  assign ordinary      = !sel_close_reg && (sel_count_reg != 3'd0);
  assign write_wide    = {{(PTR_W - WRITE_W) {1'b0}}, write_count};
  assign fits          = fits_by_count[sel_count_reg];
  assign write_now     = sel_close_reg || (ordinary && fits);
  assign drop_now      = ordinary && !fits;
  assign after_samples = write_ptr_reg[1:0] + sel_count_reg[1:0];
  assign write_count   = write_now ? {1'b0, sel_count_reg} + pad_count : {WRITE_W{1'b0}};
  assign read_now      = occupancy >= WORD_ENTRIES;

  // room checks against constants, so that only a select waits for the count
  always @(*) begin
    for (j = 0; j < 6; j = j + 1) begin
      fits_by_count[j] = occupancy_reg <= WRITE_LIMIT - j[PTR_W-1:0];
    end
  end

  always @(*) begin
    if (!sel_close_reg) begin
      pad_count = {WRITE_W{1'b0}};
    end else if (sel_count_reg == 3'd0 && after_samples == 2'd0) begin
      // a close without samples on a word boundary still needs an entry for EOS
      pad_count = WRC_LANES;
    end else begin
      pad_count = {2'b00, 2'd0 - after_samples};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg     <= {PTR_W{1'b0}};
      read_ptr_reg      <= {RD_PTR_W{1'b0}};
      write_fields_reg  <= {FIELDS_W{1'b0}};
      write_started_reg <= 1'b0;
      overflow_reg      <= 1'b0;
      occupancy_reg     <= {PTR_W{1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_reg + write_wide;
      occupancy_reg <= occupancy_reg + write_wide - (read_now ? WORD_ENTRIES : {PTR_W{1'b0}});
      if (read_now) begin
        read_ptr_reg <= read_ptr_reg + 1'b1;
      end
      if (sel_close_reg || sel_start_reg) begin
        write_started_reg <= 1'b0;
      end else if (write_now) begin
        write_started_reg <= 1'b1;
      end
      if (sel_start_reg) begin
        write_fields_reg <= sel_fields_reg;
      end
      overflow_reg <= drop_now;
    end
  end

  assign evt_overflow = overflow_reg;

  // entries of this cycle's write, padding after the samples
  reg [WRITE_MAX*ENTRY_W-1:0] write_entries;
  localparam [ENTRY_W-1:0] PAD_ENTRY = {1'b0, WRC_ERASED};

  always @(*) begin
    for (j = 0; j < WRITE_MAX; j = j + 1) begin
      if (j < $signed({29'd0, sel_count_reg})) begin
        write_entries[j*ENTRY_W+:ENTRY_W] = sel_entries_reg[j*ENTRY_W+:ENTRY_W];
      end else begin
        write_entries[j*ENTRY_W+:ENTRY_W] = PAD_ENTRY;
      end
    end
  end

  // banked entry store, one write port per bank
  wire [BANK_W-1:0] write_bank_base = write_ptr_reg[BANK_W-1:0];
  wire [ROW_W-1:0] write_row_base = write_ptr_reg[BANK_W+:ROW_W];
  wire [ROW_W-1:0] read_row = read_ptr_reg[WORD_W-1:1];
  wire [ENTRY_W-1:0] bank_read[0:BANKS-1];

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      reg  [ENTRY_W-1:0] store_reg                                           [0:ROWS-1];
      wire [ BANK_W-1:0] slot = bank - write_bank_base;
      wire [       31:0] slot_index = {{(32 - BANK_W) {1'b0}}, slot};
      // the top bank never wraps to the next row
      /* verilator lint_off CMPCONST */
      wire               wrap = bank < write_bank_base;
      /* verilator lint_on CMPCONST */
      wire [  ROW_W-1:0] row = write_row_base + {{(ROW_W - 1) {1'b0}}, wrap};
      wire               enable = {1'b0, slot} < write_count;

      always @(posedge clk) begin
        if (enable) begin
          store_reg[row] <= write_entries[slot_index*ENTRY_STRIDE+:ENTRY_W];
        end
      end

      assign bank_read[bank] = store_reg[read_row];
    end
  endgenerate

  // per-word sideband
  reg                word_sos_reg   [0:WORDS-1];
  reg                word_eos_reg   [0:WORDS-1];
  reg [FIELDS_W-1:0] word_fields_reg[0:WORDS-1];

  // a write of up to eight entries touches at most three words
  localparam TOUCH = 3;

  // word positions relative to the word holding the write pointer
  wire [       4:0] span_end = {3'b000, write_ptr_reg[1:0]} + {1'b0, write_count};
  reg  [WORD_W-1:0] touch_word                                                    [0:TOUCH-1];
  reg  [ TOUCH-1:0] touch_start;
  reg  [ TOUCH-1:0] touch_last;

  always @(*) begin
    for (d = 0; d < TOUCH; d = d + 1) begin
      touch_word[d] = write_ptr_reg[2+:WORD_W] + d[WORD_W-1:0];
      if (d == 0) begin
        touch_start[d] = write_ptr_reg[1:0] == 2'b00 && write_count != {WRITE_W{1'b0}};
      end else begin
        touch_start[d] = span_end > {d[2:0], 2'b00};
      end
      touch_last[d] = sel_close_reg && span_end > {d[2:0], 2'b00} &&
          span_end <= {d[2:0], 2'b00} + 5'd4;
    end
  end

  always @(posedge clk) begin
    if (write_count != {WRITE_W{1'b0}}) begin
      for (d = 0; d < TOUCH; d = d + 1) begin
        if (touch_start[d]) begin
          word_sos_reg[touch_word[d]]    <= (d == 0) && !write_started_reg;
          word_eos_reg[touch_word[d]]    <= touch_last[d];
          word_fields_reg[touch_word[d]] <= write_fields_reg;
        end else if (touch_last[d]) begin
          word_eos_reg[touch_word[d]] <= 1'b1;
        end
      end
    end
  end

  // committed target of each sector, by seq
  reg [TARGET_PAIR_W-1:0] target_by_seq_reg[0:SEQS-1];

  always @(posedge clk) begin : p_targets
    integer seq;

    if (!rst_n) begin
      for (seq = 0; seq < SEQS; seq = seq + 1) begin
        target_by_seq_reg[seq] <= {TARGET_PAIR_W{1'b0}};
      end
    end else if (in_valid_reg && in_sos) begin
      target_by_seq_reg[in_sb_reg[WRC_SB_SEQ_LSB+:WRC_SEQ_W]] <= in_target_reg;
    end
  end

  // output word
  reg                  out_valid_reg;
  reg  [         31:0] out_data_reg;
  reg  [WRC_LANES-1:0] out_dec_reg;
  reg  [ WRC_SB_W-1:0] out_sb_reg;
  reg  [TARGET_PAIR_W-1:0] out_target_reg;
  reg  [         31:0] read_data;
  reg  [WRC_LANES-1:0] read_dec;
  reg  [ WRC_SB_W-1:0] read_sb;
  reg  [  ENTRY_W-1:0] read_entry;

  wire [   WORD_W-1:0] read_word = read_ptr_reg[WORD_W-1:0];

  always @(*) begin
    for (j = 0; j < WRC_LANES; j = j + 1) begin
      read_entry = bank_read[{read_ptr_reg[0], j[1:0]}];
      read_data[j*WRC_TR_W+:WRC_TR_W] = read_entry[WRC_TR_W-1:0];
      read_dec[j] = read_entry[WRC_TR_W];
    end
    read_sb = {WRC_SB_W{1'b0}};
    read_sb[WRC_SB_SOS] = word_sos_reg[read_word];
    read_sb[WRC_SB_EOS] = word_eos_reg[read_word];
    read_sb[WRC_SB_SEQ_LSB+:FIELDS_W] = word_fields_reg[read_word];
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      out_sb_reg     <= {WRC_SB_W{1'b0}};
      out_target_reg <= {TARGET_PAIR_W{1'b0}};
    end else begin
      out_valid_reg  <= read_now;
      out_sb_reg     <= read_now ? read_sb : {WRC_SB_W{1'b0}};
      out_target_reg <= target_by_seq_reg[read_sb[WRC_SB_SEQ_LSB+:WRC_SEQ_W]];
    end
  end

  always @(posedge clk) begin
    out_data_reg <= read_data;
    out_dec_reg  <= read_dec;
  end

  assign al_valid = out_valid_reg;
  assign al_data  = out_data_reg;
  assign al_dec   = out_dec_reg;
  assign al_sb    = out_sb_reg;
  assign al_desc  = {{(WRC_DESC_W - TARGET_PAIR_W) {1'b0}}, out_target_reg};

endmodule
