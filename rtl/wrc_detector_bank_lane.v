module wrc_detector_bank_lane #(
    parameter SETS    = 16,
    parameter SET_W   = 4,
    parameter TABLE_W = 1152
) (
    input wire clk,
    input wire rst_n,

    // store writes
    input wire        wr_en,
    input wire        wr_half,
    input wire [ 7:0] wr_index,
    input wire [31:0] wr_data,

    // window descriptors
    input wire             open_valid,
    input wire             open_half,
    input wire             open_first,
    input wire [      3:0] open_state,
    input wire [     15:0] open_history,
    input wire [SET_W-1:0] open_set,
    input wire             open_context,
    input wire             end_valid,
    input wire             end_half,
    input wire [      9:0] end_data_end,
    input wire [      9:0] end_erase_from,
    input wire             end_codeword_last,
    input wire             end_abort,
    input wire             ready_valid,
    input wire             ready_half,
    input wire             ready_history_valid,
    input wire [     15:0] ready_history,
    input wire             cancel_valid,
    input wire             cancel_half,
    input wire [ SETS-1:0] set_ready,

    // dispatch
    output wire               start_request,
    output wire [  SET_W-1:0] start_set,
    input  wire               start_grant,
    input  wire [TABLE_W-1:0] table_data,

    // placement state
    output wire [1:0] half_busy,
    output wire       next_half,
    output wire       next_context,
    output wire       running,
    output wire [8:0] pairs_left,

    // replay windows read their pairs from a replay stream
    output wire        replay_fetch,
    output wire [ 2:0] replay_sub,
    output wire        replay_last,
    input  wire [31:0] replay_word,
    input  wire [23:0] replay_prior,

    // engine output
    output wire             window_start,
    output wire             pair_valid,
    output wire             pair_context,
    output wire [     11:0] pair_llr,
    output wire [      1:0] pair_dec,
    output wire [      1:0] pair_erase,
    output wire [      1:0] pair_emit,
    output wire             pair_window_end,
    output wire             pair_codeword_end,
    output wire             pair_abort,
    output wire             done_valid,
    output wire [SET_W-1:0] done_set
);

  `include "wrc_defs.vh"

  localparam HALF_WORDS = 160;
  localparam STORE_DEPTH = 2 * HALF_WORDS;
  localparam ADDR_W = 9;
  localparam REL_W = 10;
  localparam [REL_W-1:0] DATA_START = 10'd64;
  localparam [REL_W-1:0] TAIL_BITS = 10'd64;
  localparam TAG_W = SET_W + 4;
  localparam TAG_ERASE_LSB = SET_W;
  localparam TAG_DATA_END = SET_W + 2;
  localparam TAG_CONTEXT = SET_W + 3;
  localparam [WRC_EQ_W-1:0] ERASED = WRC_ERASED;

  // descriptors of the two halves
  reg [1:0] busy_reg;
  reg [1:0] ready_reg;
  reg [1:0] first_reg;
  reg [3:0] state_reg[0:1];
  reg [15:0] history_reg[0:1];
  reg [SET_W-1:0] set_reg[0:1];
  reg [1:0] context_reg;
  reg [REL_W-1:0] data_end_reg[0:1];
  reg [REL_W-1:0] sample_end_reg[0:1];
  reg [REL_W-1:0] erase_from_reg[0:1];
  reg [1:0] codeword_last_reg;
  reg [1:0] abort_reg;

  // read pointer
  reg run_reg;
  reg run_next;
  reg half_reg;
  reg half_next;
  reg [REL_W-1:0] rel_reg;
  reg [REL_W-1:0] rel_next;
  reg first_pair_reg;
  reg first_pair_next;
  reg next_half_reg;
  reg next_half_next;

  wire [REL_W-1:0] rel_odd = rel_reg + 1'b1;
  wire [REL_W-1:0] rel_after = rel_reg + 10'd2;
  wire last_pair = run_reg & (rel_after >= sample_end_reg[half_reg]);
  wire can_start = !run_reg | last_pair;
  wire                 candidate_ready = busy_reg[next_half_reg] & ready_reg[next_half_reg] &
      set_ready[set_reg[next_half_reg]];
  wire start = start_grant;
  wire [1:0] emit;
  wire [1:0] substitute;
  wire data_end_pair;

  assign start_request = can_start & candidate_ready;
  assign start_set = set_reg[next_half_reg];

  assign emit[0] = run_reg & (rel_reg >= DATA_START) & (rel_reg < data_end_reg[half_reg]);
  assign emit[1] = run_reg & (rel_reg >= DATA_START) & (rel_odd < data_end_reg[half_reg]);
  assign data_end_pair = run_reg & (rel_after >= data_end_reg[half_reg]) &
      (rel_reg < data_end_reg[half_reg]);
  assign substitute[0] = (rel_reg >= erase_from_reg[half_reg]);
  assign substitute[1] = (rel_odd >= erase_from_reg[half_reg]);

  always @(*) begin
    run_next = run_reg;
    half_next = half_reg;
    rel_next = rel_after;
    first_pair_next = 1'b0;
    next_half_next = next_half_reg;

    if (last_pair) begin
      run_next = 1'b0;
    end
    if (start) begin
      run_next = 1'b1;
      half_next = next_half_reg;
      rel_next = first_reg[next_half_reg] ? DATA_START : {REL_W{1'b0}};
      first_pair_next = 1'b1;
      next_half_next = !next_half_reg;
    end
  end

  // the tail is rounded up to whole pairs
  wire [REL_W-1:0] end_sample_end = end_data_end + TAIL_BITS +
      {{(REL_W - 1) {1'b0}}, end_data_end[0]};

  integer half;
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 2'b00;
      ready_reg <= 2'b00;
      first_reg <= 2'b00;
      context_reg <= 2'b00;
      codeword_last_reg <= 2'b00;
      abort_reg <= 2'b00;
      for (half = 0; half < 2; half = half + 1) begin
        state_reg[half] <= 4'd0;
        history_reg[half] <= 16'd0;
        set_reg[half] <= {SET_W{1'b0}};
        data_end_reg[half] <= {REL_W{1'b0}};
        sample_end_reg[half] <= {REL_W{1'b0}};
        erase_from_reg[half] <= {REL_W{1'b1}};
      end
      run_reg <= 1'b0;
      half_reg <= 1'b0;
      rel_reg <= {REL_W{1'b0}};
      first_pair_reg <= 1'b0;
      next_half_reg <= 1'b0;
    end else begin
      if (last_pair) begin
        busy_reg[half_reg]  <= 1'b0;
        ready_reg[half_reg] <= 1'b0;
      end
      if (open_valid) begin
        busy_reg[open_half] <= 1'b1;
        ready_reg[open_half] <= 1'b0;
        first_reg[open_half] <= open_first;
        state_reg[open_half] <= open_state;
        history_reg[open_half] <= open_first ? open_history : {ERASED, ERASED};
        set_reg[open_half] <= open_set;
        context_reg[open_half] <= open_context;
        erase_from_reg[open_half] <= {REL_W{1'b1}};
      end
      if (end_valid) begin
        data_end_reg[end_half] <= end_data_end;
        sample_end_reg[end_half] <= end_sample_end;
        erase_from_reg[end_half] <= end_erase_from;
        codeword_last_reg[end_half] <= end_codeword_last;
        abort_reg[end_half] <= end_abort;
      end
      if (ready_valid) begin
        ready_reg[ready_half] <= 1'b1;
        if (ready_history_valid) begin
          history_reg[ready_half] <= ready_history;
        end
      end
      if (cancel_valid) begin
        busy_reg[cancel_half]  <= 1'b0;
        ready_reg[cancel_half] <= 1'b0;
      end
      run_reg <= run_next;
      half_reg <= half_next;
      rel_reg <= rel_next;
      first_pair_reg <= first_pair_next;
      next_half_reg <= next_half_next;
    end
  end

  assign half_busy = busy_reg;
  assign next_half = next_half_reg;
  assign next_context = context_reg[next_half_reg];
  assign running = run_reg;

  // pairs still to read, the current one included
  // the count is registered from the next read pointer and window end to keep the subtraction
  // out of the scheduler's placement path
  reg [8:0] pairs_left_reg;
  wire [REL_W-1:0] sample_end_running = (end_valid & (end_half == half_reg)) ? end_sample_end :
      sample_end_reg[half_reg];
  wire [REL_W-1:0] sample_end_starting = (end_valid & (end_half == next_half_reg)) ?
      end_sample_end : sample_end_reg[next_half_reg];
  wire [REL_W-1:0] left_running = sample_end_running - rel_after;
  wire [REL_W-1:0] left_starting = sample_end_starting -
      (first_reg[next_half_reg] ? DATA_START : {REL_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      pairs_left_reg <= 9'd0;
    end else if (start) begin
      pairs_left_reg <= left_starting[REL_W-1:1];
    end else if (run_next) begin
      pairs_left_reg <= left_running[REL_W-1:1];
    end else begin
      pairs_left_reg <= 9'd0;
    end
  end

  assign pairs_left = pairs_left_reg;

  // both ends are even
  wire unused_ok;
  assign unused_ok = &{1'b0, left_running[0], left_starting[0]};

  // input store, or the replay stream for a replay window
  wire fetch = run_reg & !rel_reg[1];
  wire replay_half = context_reg[half_reg];

  assign replay_fetch = fetch & replay_half;
  assign replay_sub = rel_reg[4:2];
  assign replay_last = last_pair & replay_half;
  wire [ADDR_W-1:0] wr_addr = (wr_half ? HALF_WORDS[ADDR_W-1:0] : {ADDR_W{1'b0}}) +
      {1'b0, wr_index};
  wire [ADDR_W-1:0] rd_addr = (half_reg ? HALF_WORDS[ADDR_W-1:0] : {ADDR_W{1'b0}}) +
      {1'b0, rel_reg[REL_W-1:2]};
  wire [31:0] store_data;

  wrc_ram_1r1w #(
      .DEPTH(STORE_DEPTH),
      .WIDTH(32)
  ) u_store (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (fetch & !replay_half),
      .rd_addr(rd_addr),
      .rd_data(store_data)
  );

  // pair stage
  reg             pair_valid_reg;
  reg             pair_first_reg;
  reg             pair_last_reg;
  reg             pair_known_reg;
  reg [      3:0] pair_state_reg;
  reg [     15:0] pair_history_reg;
  reg             pair_upper_reg;
  reg             pair_fetch_reg;
  reg [      1:0] pair_emit_reg;
  reg [      1:0] pair_substitute_reg;
  reg             pair_context_reg;
  reg [SET_W-1:0] pair_set_reg;
  reg             pair_data_end_reg;
  reg [     31:0] word_reg;
  reg [     23:0] prior_word_reg;

  wire            fetched_context;
  wire [    31:0] fetched = fetched_context ? replay_word : store_data;

  // the flags are final once the last pair is read, and that happens before the last
  // data bit leaves the engine because the 32 tail pairs take fewer cycles than the engine
  reg             closing_codeword_last_reg;
  reg             closing_abort_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_reg <= 1'b0;
      pair_first_reg <= 1'b0;
      pair_last_reg <= 1'b0;
      pair_known_reg <= 1'b0;
      pair_state_reg <= 4'd0;
      pair_history_reg <= 16'd0;
      pair_upper_reg <= 1'b0;
      pair_fetch_reg <= 1'b0;
      pair_emit_reg <= 2'b00;
      pair_substitute_reg <= 2'b00;
      pair_context_reg <= 1'b0;
      pair_set_reg <= {SET_W{1'b0}};
      pair_data_end_reg <= 1'b0;
      word_reg <= 32'd0;
      prior_word_reg <= 24'd0;
      closing_codeword_last_reg <= 1'b0;
      closing_abort_reg <= 1'b0;
    end else begin
      pair_valid_reg <= run_reg;
      pair_first_reg <= first_pair_reg;
      pair_last_reg <= last_pair;
      pair_known_reg <= first_reg[half_reg];
      pair_state_reg <= state_reg[half_reg];
      pair_history_reg <= history_reg[half_reg];
      pair_upper_reg <= rel_reg[1];
      pair_fetch_reg <= fetch;
      pair_emit_reg <= emit;
      pair_substitute_reg <= substitute;
      pair_context_reg <= context_reg[half_reg];
      pair_set_reg <= set_reg[half_reg];
      pair_data_end_reg <= data_end_pair;
      if (last_pair) begin
        closing_codeword_last_reg <= codeword_last_reg[half_reg];
        closing_abort_reg <= abort_reg[half_reg];
      end
      if (pair_fetch_reg) begin
        word_reg <= fetched;
        prior_word_reg <= replay_prior;
      end
    end
  end

  assign fetched_context = pair_context_reg;
  wire [     31:0] word = pair_fetch_reg ? fetched : word_reg;
  wire [     23:0] prior_word = pair_fetch_reg ? replay_prior : prior_word_reg;
  wire [     11:0] pair_prior = pair_context_reg ? (pair_upper_reg ? prior_word[23:12] :
      prior_word[11:0]) : 12'd0;
  wire [     15:0] raw_pair = pair_upper_reg ? word[31:16] : word[15:0];
  wire [      7:0] sample0 = pair_substitute_reg[0] ? ERASED : raw_pair[7:0];
  wire [      7:0] sample1 = pair_substitute_reg[1] ? ERASED : raw_pair[15:8];
  wire [      1:0] erased = {sample1 == ERASED, sample0 == ERASED};

  wire [TAG_W-1:0] in_tag = {pair_context_reg, pair_data_end_reg, erased, pair_set_reg};

  wire             out_valid;
  wire             out_first;
  wire             out_last;
  wire [      1:0] out_emit;
  wire [     11:0] out_llr;
  wire [      1:0] out_dec;
  wire [TAG_W-1:0] out_tag;

  wrc_sova_engine #(
      .TAG_W  (TAG_W),
      .TABLE_W(TABLE_W)
  ) u_engine (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (pair_valid_reg),
      .in_first  (pair_first_reg),
      .in_last   (pair_last_reg),
      .in_known  (pair_first_reg & pair_known_reg),
      .in_state  (pair_state_reg),
      .in_history(pair_history_reg),
      .in_sample ({sample1, sample0}),
      .in_prior  (pair_prior),
      .in_emit   (pair_emit_reg),
      .in_tag    (in_tag),
      .in_table  (table_data),
      .out_valid (out_valid),
      .out_first (out_first),
      .out_last  (out_last),
      .out_emit  (out_emit),
      .out_llr   (out_llr),
      .out_dec   (out_dec),
      .out_tag   (out_tag)
  );

  assign window_start = out_valid & out_first;
  assign pair_valid = out_valid & (out_emit != 2'b00);
  assign pair_context = out_tag[TAG_CONTEXT];
  assign pair_llr = out_llr;
  assign pair_dec = out_dec;
  assign pair_erase = out_tag[TAG_ERASE_LSB+:2];
  assign pair_emit = out_emit;
  assign pair_window_end = out_tag[TAG_DATA_END];
  assign pair_codeword_end = closing_codeword_last_reg;
  assign pair_abort = closing_abort_reg;
  // replay windows hold no reference, their set is pinned by the slot
  assign done_valid = out_valid & out_last & !out_tag[TAG_CONTEXT];
  assign done_set = out_tag[SET_W-1:0];

endmodule
