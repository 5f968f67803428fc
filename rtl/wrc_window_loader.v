module wrc_window_loader #(
    parameter ENGINES  = 4,
    parameter ENGINE_W = 2,
    parameter SET_W    = 4
) (
    input wire clk,
    input wire rst_n,

    input wire        fr_valid,
    input wire [31:0] fr_data,
    input wire [21:0] fr_sb,
    input wire [35:0] fr_desc,

    // sample buffer slot taken by the sector, a cycle after its SOS word
    input wire [5:0] sector_take,

    // table set of each sector
    input  wire             alloc_ok,
    input  wire [SET_W-1:0] alloc_set,
    output reg              alloc_valid,
    output reg  [SET_W-1:0] alloc_take,
    output reg  [      1:0] alloc_zone,
    output reg  [      7:0] alloc_g1,
    output reg  [      7:0] alloc_g2,
    output reg              close_valid,
    output reg  [SET_W-1:0] close_set,
    output reg              exhausted_valid,
    output reg  [      7:0] exhausted_tag,

    // placement
    input  wire                target_valid,
    input  wire [ENGINE_W-1:0] target_engine,
    input  wire                target_half,
    output wire [ ENGINES-1:0] loading_mask,
    output wire                place_due,
    output wire                placing,
    output wire [         8:0] place_beats,

    // per-slot commands, slot s in bits of index s
    output reg [           1:0] slot_write,
    output reg [           1:0] slot_open,
    output reg [           1:0] slot_end,
    output reg [           1:0] slot_commit,
    output reg [           1:0] slot_ready,
    output reg [           1:0] slot_cancel,
    output reg [2*ENGINE_W-1:0] slot_engine,
    output reg [           1:0] slot_half,
    output reg [          15:0] slot_index,
    output reg [           1:0] slot_first,
    output reg [          19:0] slot_data_end,
    output reg [          19:0] slot_erase_from,
    output reg [           8:0] slot_reserve_beats,
    output reg [           1:0] slot_release,
    output reg [          17:0] slot_release_beats,
    output reg [           1:0] slot_codeword_last,
    output reg [           1:0] slot_abort,
    output reg [          31:0] cmd_data,
    output reg [           3:0] cmd_state,
    output reg [          15:0] cmd_history,
    output reg [     SET_W-1:0] cmd_set,
    output reg [           7:0] cmd_tag,
    output reg [           5:0] cmd_take
);

  `include "wrc_defs.vh"

  localparam SLOTS = 2;
  localparam INDEX_W = 8;
  localparam REL_W = 10;
  localparam WORD_W = 14;
  localparam WINDOW_W = 7;
  localparam [INDEX_W-1:0] LAST_INDEX = 8'd159;
  localparam [INDEX_W-1:0] WINDOW0_FIRST_INDEX = 8'd16;
  localparam [INDEX_W-1:0] COMMIT_INDEX = 8'd16;
  localparam [INDEX_W-1:0] READY_INDEX_FIRST = 8'd24;
  localparam [WORD_W-1:0] HISTORY_WORD = 14'd7;
  localparam [WORD_W-1:0] OPEN_WORD_FIRST = 14'd8;
  localparam [REL_W-1:0] DATA_END_FULL = 10'd576;
  localparam [WRC_CW_LEN_W+1:0] DATA_END_FULL_WIDE = 18'd576;
  localparam [REL_W-1:0] ERASE_NONE = 10'd1023;
  localparam [REL_W-1:0] DATA_START = 10'd64;
  localparam BEATS_W = 9;
  localparam [BEATS_W-1:0] BEATS_BEFORE_DATA = 9'd15;

  // input register
  reg                  in_valid_reg;
  reg [          31:0] in_data_reg;
  reg [  WRC_SB_W-1:0] in_sb_reg;
  reg [WRC_DESC_W-1:0] in_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_data_reg <= 32'd0;
      in_sb_reg <= {WRC_SB_W{1'b0}};
      in_desc_reg <= {WRC_DESC_W{1'b0}};
    end else begin
      in_valid_reg <= fr_valid;
      in_data_reg <= fr_data;
      in_sb_reg <= fr_sb;
      in_desc_reg <= fr_desc;
    end
  end

  wire word_sos = in_valid_reg & in_sb_reg[WRC_SB_SOS];
  wire word_eos = in_valid_reg & in_sb_reg[WRC_SB_EOS];
  wire word_cwe = in_sb_reg[WRC_SB_CWE];
  wire word_abort = in_sb_reg[WRC_SB_ABORT];
  wire [1:0] word_last_lane = in_sb_reg[WRC_SB_LAST_LSB+:2];
  wire [WRC_TAG_W-1:0] word_tag = in_sb_reg[WRC_SB_TAG_LSB+:WRC_TAG_W];

  // sector state
  reg active_reg;
  reg active_next;
  reg keep_reg;
  reg keep_next;
  reg [WORD_W-1:0] word_reg;
  reg [WORD_W-1:0] word_next;
  reg [WRC_CW_LEN_W-1:0] length_reg;
  reg [WRC_STATE_W-1:0] state_reg;
  reg [WRC_TAG_W-1:0] tag_reg;
  reg [WRC_TAKE_W-1:0] take_reg;
  reg [SET_W-1:0] set_reg;
  reg [15:0] history_reg;
  reg [WINDOW_W-1:0] window_reg;
  reg [WINDOW_W-1:0] window_next;
  reg [WORD_W-1:0] open_word_reg;
  reg [WORD_W-1:0] open_word_next;

  // precomputed data end and last flag of the next window
  reg [REL_W-1:0] next_data_end_reg;
  reg next_last_reg;
  reg next_needed_reg;

  wire [WORD_W-1:0] word_index = word_sos ? {WORD_W{1'b0}} : word_reg;
  wire [WRC_CW_LEN_W-1:0] sector_length = word_sos ?
      in_desc_reg[WRC_DESC_CWLEN_LSB+:WRC_CW_LEN_W] : length_reg;
  wire sector_keep = word_sos ? alloc_ok : keep_reg;

  // window w covers relative bits r = b - 512w + 64
  wire [WRC_CW_LEN_W+1:0] window_base = {2'b00, window_reg, 9'd0};
  wire [WRC_CW_LEN_W+1:0] length_rel = {2'b00, length_reg} + 18'd64 - window_base;

  always @(posedge clk) begin
    if (!rst_n) begin
      next_data_end_reg <= DATA_END_FULL;
      next_last_reg <= 1'b0;
      next_needed_reg <= 1'b0;
    end else begin
      next_data_end_reg <= (length_rel >= DATA_END_FULL_WIDE) ? DATA_END_FULL :
          length_rel[REL_W-1:0];
      next_last_reg <= (length_rel <= DATA_END_FULL_WIDE);
      next_needed_reg <= ({2'b00, length_reg} > window_base);
    end
  end

  // open windows
  reg [         SLOTS-1:0] slot_valid_reg;
  reg [         SLOTS-1:0] slot_valid_next;
  reg [SLOTS*ENGINE_W-1:0] slot_engine_reg;
  reg [SLOTS*ENGINE_W-1:0] slot_engine_next;
  reg [         SLOTS-1:0] slot_half_reg;
  reg [         SLOTS-1:0] slot_half_next;
  reg [ SLOTS*INDEX_W-1:0] slot_index_reg;
  reg [ SLOTS*INDEX_W-1:0] slot_index_next;
  reg [         SLOTS-1:0] slot_first_reg;
  reg [         SLOTS-1:0] slot_first_next;
  reg [   SLOTS*REL_W-1:0] slot_data_end_reg;
  reg [   SLOTS*REL_W-1:0] slot_data_end_next;
  reg [         SLOTS-1:0] slot_last_reg;
  reg [         SLOTS-1:0] slot_last_next;
  reg [         SLOTS-1:0] slot_committed_reg;
  reg [         SLOTS-1:0] slot_committed_next;
  reg [         SLOTS-1:0] slot_ready_reg;
  reg [         SLOTS-1:0] slot_ready_next;
  reg [ SLOTS*BEATS_W-1:0] slot_beats_reg;
  reg [ SLOTS*BEATS_W-1:0] slot_beats_next;

  genvar engine;
  generate
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin : g_loading
      assign loading_mask[engine] =
          (slot_valid_reg[0] & (slot_engine_reg[0+:ENGINE_W] == engine)) |
          (slot_valid_reg[1] & (slot_engine_reg[ENGINE_W+:ENGINE_W] == engine));
    end
  endgenerate

  // command outputs of this word
  reg [SLOTS-1:0] write_cmd;
  reg [SLOTS-1:0] open_cmd;
  reg [SLOTS-1:0] end_cmd;
  reg [SLOTS-1:0] commit_cmd;
  reg [SLOTS-1:0] ready_cmd;
  reg [SLOTS-1:0] cancel_cmd;
  reg [SLOTS*INDEX_W-1:0] index_cmd;
  reg [SLOTS*REL_W-1:0] data_end_cmd;
  reg [SLOTS*REL_W-1:0] erase_from_cmd;
  reg [SLOTS-1:0] last_cmd;
  reg [SLOTS-1:0] abort_cmd;
  reg [SLOTS-1:0] release_cmd;
  reg [SLOTS*BEATS_W-1:0] release_beats_cmd;
  reg alloc_cmd;
  reg close_cmd;
  reg exhausted_cmd;

  wire first_window = (window_reg == {WINDOW_W{1'b0}});
  wire in_sector = word_sos | active_reg;
  wire open_slot = slot_valid_reg[0];

  // a line window opens on this word, on the target if there is one
  assign place_due = in_valid_reg & active_reg & keep_reg & !word_sos &
      (word_reg == open_word_reg) & next_needed_reg & (first_window | !word_eos);

  integer slot;
  integer open_index;
  reg [INDEX_W-1:0] index;
  reg [REL_W-1:0] received_end;
  reg [REL_W-1:0] data_end;
  reg was_committed;
  reg was_ready;
  reg trimmed;

  always @(*) begin
    active_next = active_reg;
    keep_next = keep_reg;
    word_next = word_reg;
    window_next = window_reg;
    open_word_next = open_word_reg;
    slot_valid_next = slot_valid_reg;
    slot_engine_next = slot_engine_reg;
    slot_half_next = slot_half_reg;
    slot_index_next = slot_index_reg;
    slot_first_next = slot_first_reg;
    slot_data_end_next = slot_data_end_reg;
    slot_last_next = slot_last_reg;
    slot_committed_next = slot_committed_reg;
    slot_ready_next = slot_ready_reg;
    slot_beats_next = slot_beats_reg;

    write_cmd = {SLOTS{1'b0}};
    open_cmd = {SLOTS{1'b0}};
    end_cmd = {SLOTS{1'b0}};
    commit_cmd = {SLOTS{1'b0}};
    ready_cmd = {SLOTS{1'b0}};
    cancel_cmd = {SLOTS{1'b0}};
    index_cmd = slot_index_reg;
    data_end_cmd = slot_data_end_reg;
    erase_from_cmd = {SLOTS{ERASE_NONE}};
    last_cmd = slot_last_reg;
    abort_cmd = {SLOTS{1'b0}};
    release_cmd = {SLOTS{1'b0}};
    release_beats_cmd = {(SLOTS * BEATS_W) {1'b0}};
    alloc_cmd = 1'b0;
    close_cmd = 1'b0;
    exhausted_cmd = 1'b0;
    index = {INDEX_W{1'b0}};
    received_end = {REL_W{1'b0}};
    data_end = {REL_W{1'b0}};
    was_committed = 1'b0;
    was_ready = 1'b0;
    trimmed = 1'b0;
    open_index = open_slot ? 1 : 0;

    if (in_valid_reg & in_sector) begin
      word_next = word_index + 1'b1;

      // sector start takes a table set or drops the sector
      if (word_sos) begin
        active_next = 1'b1;
        keep_next = alloc_ok;
        alloc_cmd = alloc_ok;
        exhausted_cmd = !alloc_ok;
        window_next = {WINDOW_W{1'b0}};
        open_word_next = OPEN_WORD_FIRST;
      end

      // open the next window on its first word
      if (place_due & target_valid) begin
        open_cmd[open_slot] = 1'b1;
        slot_valid_next[open_slot] = 1'b1;
        slot_engine_next[open_index*ENGINE_W+:ENGINE_W] = target_engine;
        slot_half_next[open_slot] = target_half;
        slot_index_next[open_index*INDEX_W+:INDEX_W] = first_window ?
            WINDOW0_FIRST_INDEX : {INDEX_W{1'b0}};
        slot_first_next[open_slot] = first_window;
        slot_data_end_next[open_index*REL_W+:REL_W] = next_data_end_reg;
        slot_last_next[open_slot] = next_last_reg;
        slot_committed_next[open_slot] = 1'b0;
        slot_ready_next[open_slot] = 1'b0;
        slot_beats_next[open_index*BEATS_W+:BEATS_W] = place_beats;
        window_next = window_reg + 1'b1;
        open_word_next = open_word_reg + (first_window ? 14'd112 : 14'd128);
      end

      // write, commit and ready per open window
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (slot_valid_next[slot] & sector_keep) begin
          index = slot_index_next[slot*INDEX_W+:INDEX_W];
          was_committed = slot_committed_next[slot];
          was_ready = slot_ready_next[slot];
          write_cmd[slot] = 1'b1;
          end_cmd[slot] = open_cmd[slot];
          index_cmd[slot*INDEX_W+:INDEX_W] = index;
          data_end_cmd[slot*REL_W+:REL_W] = slot_data_end_next[slot*REL_W+:REL_W];
          last_cmd[slot] = slot_last_next[slot];

          if (index == COMMIT_INDEX) begin
            slot_committed_next[slot] = 1'b1;
          end
          if (index == (slot_first_next[slot] ? READY_INDEX_FIRST : COMMIT_INDEX)) begin
            slot_ready_next[slot] = 1'b1;
          end

          // the last word of the sector ends every open window
          if (word_eos) begin
            received_end = {index, 2'b00} + {{(REL_W - 2) {1'b0}}, word_last_lane} + 1'b1;
            data_end = slot_data_end_next[slot*REL_W+:REL_W];
            trimmed = word_abort & word_cwe & (received_end < data_end);
            if (trimmed) begin
              data_end = received_end;
            end
            end_cmd[slot] = 1'b1;
            data_end_cmd[slot*REL_W+:REL_W] = data_end;
            erase_from_cmd[slot*REL_W+:REL_W] = {index, 2'b00} + 10'd4;
            last_cmd[slot] = slot_last_next[slot] |
                (word_abort & word_cwe & (received_end <= DATA_END_FULL));
            abort_cmd[slot] = word_abort & last_cmd[slot];
            // the beats that the window will not write go back
            release_cmd[slot] = 1'b1;
            if (data_end <= DATA_START) begin
              release_beats_cmd[slot*BEATS_W+:BEATS_W] = slot_beats_next[slot*BEATS_W+:BEATS_W];
            end else if (trimmed) begin
              release_beats_cmd[slot*BEATS_W+:BEATS_W] = slot_beats_next[slot*BEATS_W+:BEATS_W] -
                  ({1'b0, index} - BEATS_BEFORE_DATA);
            end
            if (data_end <= 10'd64) begin
              cancel_cmd[slot] = 1'b1;
              slot_committed_next[slot] = 1'b0;
              slot_ready_next[slot] = 1'b0;
            end else begin
              slot_committed_next[slot] = 1'b1;
              slot_ready_next[slot] = 1'b1;
            end
            slot_valid_next[slot] = 1'b0;
          end else if (index == LAST_INDEX) begin
            slot_valid_next[slot] = 1'b0;
          end

          commit_cmd[slot] = slot_committed_next[slot] & !was_committed;
          ready_cmd[slot] = slot_ready_next[slot] & !was_ready;
          slot_index_next[slot*INDEX_W+:INDEX_W] = index + 1'b1;
        end
      end

      if (word_eos) begin
        active_next = 1'b0;
        keep_next   = 1'b0;
        close_cmd   = sector_keep;
      end
    end
  end

  assign placing = |open_cmd;

  // beats of the next window, ceil((data_end - 64) / 4)
  wire [REL_W+1:0] next_data_bits = {2'b00, next_data_end_reg} - {2'b00, DATA_START} + 12'd3;
  assign place_beats = (next_data_end_reg > DATA_START) ? next_data_bits[BEATS_W+1:2] :
      {BEATS_W{1'b0}};

  wire unused_ok;
  assign unused_ok = &{1'b0, next_data_bits[REL_W+1], next_data_bits[1:0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      keep_reg <= 1'b0;
      word_reg <= {WORD_W{1'b0}};
      window_reg <= {WINDOW_W{1'b0}};
      open_word_reg <= OPEN_WORD_FIRST;
      length_reg <= {WRC_CW_LEN_W{1'b0}};
      state_reg <= {WRC_STATE_W{1'b0}};
      tag_reg <= {WRC_TAG_W{1'b0}};
      take_reg <= {WRC_TAKE_W{1'b0}};
      set_reg <= {SET_W{1'b0}};
      history_reg <= 16'd0;
      slot_valid_reg <= {SLOTS{1'b0}};
      slot_engine_reg <= {(SLOTS * ENGINE_W) {1'b0}};
      slot_half_reg <= {SLOTS{1'b0}};
      slot_index_reg <= {(SLOTS * INDEX_W) {1'b0}};
      slot_first_reg <= {SLOTS{1'b0}};
      slot_data_end_reg <= {(SLOTS * REL_W) {1'b0}};
      slot_last_reg <= {SLOTS{1'b0}};
      slot_committed_reg <= {SLOTS{1'b0}};
      slot_ready_reg <= {SLOTS{1'b0}};
      slot_beats_reg <= {(SLOTS * BEATS_W) {1'b0}};
    end else begin
      active_reg <= active_next;
      keep_reg <= keep_next;
      word_reg <= word_next;
      window_reg <= window_next;
      open_word_reg <= open_word_next;
      if (word_sos) begin
        length_reg <= sector_length;
        state_reg <= in_desc_reg[WRC_DESC_STATE_LSB+:WRC_STATE_W];
        tag_reg <= word_tag;
        take_reg <= sector_take;
        set_reg <= alloc_set;
      end
      if (in_valid_reg & (word_index == HISTORY_WORD)) begin
        history_reg <= in_data_reg[31:16];
      end
      slot_valid_reg <= slot_valid_next;
      slot_engine_reg <= slot_engine_next;
      slot_half_reg <= slot_half_next;
      slot_index_reg <= slot_index_next;
      slot_first_reg <= slot_first_next;
      slot_data_end_reg <= slot_data_end_next;
      slot_last_reg <= slot_last_next;
      slot_committed_reg <= slot_committed_next;
      slot_ready_reg <= slot_ready_next;
      slot_beats_reg <= slot_beats_next;
    end
  end

  // registered commands
  always @(posedge clk) begin
    if (!rst_n) begin
      slot_write <= {SLOTS{1'b0}};
      slot_open <= {SLOTS{1'b0}};
      slot_end <= {SLOTS{1'b0}};
      slot_commit <= {SLOTS{1'b0}};
      slot_ready <= {SLOTS{1'b0}};
      slot_cancel <= {SLOTS{1'b0}};
      slot_engine <= {(SLOTS * ENGINE_W) {1'b0}};
      slot_half <= {SLOTS{1'b0}};
      slot_index <= {(SLOTS * INDEX_W) {1'b0}};
      slot_first <= {SLOTS{1'b0}};
      slot_data_end <= {(SLOTS * REL_W) {1'b0}};
      slot_erase_from <= {(SLOTS * REL_W) {1'b0}};
      slot_reserve_beats <= {BEATS_W{1'b0}};
      slot_release <= {SLOTS{1'b0}};
      slot_release_beats <= {(SLOTS * BEATS_W) {1'b0}};
      slot_codeword_last <= {SLOTS{1'b0}};
      slot_abort <= {SLOTS{1'b0}};
      cmd_data <= 32'd0;
      cmd_state <= 4'd0;
      cmd_history <= 16'd0;
      cmd_set <= {SET_W{1'b0}};
      cmd_tag <= 8'd0;
      cmd_take <= {WRC_TAKE_W{1'b0}};
      alloc_valid <= 1'b0;
      alloc_take <= {SET_W{1'b0}};
      alloc_zone <= 2'd0;
      alloc_g1 <= 8'd0;
      alloc_g2 <= 8'd0;
      close_valid <= 1'b0;
      close_set <= {SET_W{1'b0}};
      exhausted_valid <= 1'b0;
      exhausted_tag <= 8'd0;
    end else begin
      slot_write <= write_cmd;
      slot_open <= open_cmd;
      slot_end <= end_cmd;
      slot_commit <= commit_cmd;
      slot_ready <= ready_cmd;
      slot_cancel <= cancel_cmd;
      slot_engine <= slot_engine_next;
      slot_half <= slot_half_next;
      slot_index <= index_cmd;
      slot_first <= slot_first_next;
      slot_data_end <= data_end_cmd;
      slot_erase_from <= erase_from_cmd;
      slot_reserve_beats <= place_beats;
      slot_release <= release_cmd;
      slot_release_beats <= release_beats_cmd;
      slot_codeword_last <= last_cmd;
      slot_abort <= abort_cmd;
      cmd_data <= in_data_reg;
      cmd_state <= word_sos ? in_desc_reg[WRC_DESC_STATE_LSB+:WRC_STATE_W] : state_reg;
      cmd_history <= history_reg;
      cmd_set <= word_sos ? alloc_set : set_reg;
      cmd_tag <= word_sos ? word_tag : tag_reg;
      cmd_take <= word_sos ? sector_take : take_reg;
      alloc_valid <= alloc_cmd;
      alloc_take <= alloc_set;
      alloc_zone <= in_sb_reg[WRC_SB_ZONE_LSB+:WRC_ZONE_W];
      alloc_g1 <= in_desc_reg[WRC_DESC_G1_LSB+:WRC_TARGET_W];
      alloc_g2 <= in_desc_reg[WRC_DESC_G2_LSB+:WRC_TARGET_W];
      close_valid <= close_cmd;
      close_set <= word_sos ? alloc_set : set_reg;
      exhausted_valid <= exhausted_cmd;
      exhausted_tag <= word_tag;
    end
  end

endmodule
