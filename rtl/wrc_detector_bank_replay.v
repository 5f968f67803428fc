module wrc_detector_bank_replay #(
    parameter ENGINES  = 4,
    parameter ENGINE_W = 2,
    parameter SET_W    = 4
) (
    input wire clk,
    input wire rst_n,

    // replay of one slot
    input  wire               replay_start,
    input  wire [        1:0] replay_slot,
    input  wire [        7:0] replay_tag,
    input  wire [       47:0] slot_length,
    input  wire [3*SET_W-1:0] slot_set,
    input  wire [       11:0] slot_start,
    output reg                replay_end,

    // priors
    input  wire [ 10:0] prior_entries,
    input  wire         prior_full,
    input  wire         prior_done,
    input  wire         prior_length_error,
    output reg  [ 10:0] ring_base,
    output reg          ring_rd_en,
    output reg  [  5:0] ring_rd_entry,
    input  wire [191:0] ring_rd_data,

    // engine state
    input  wire [2*ENGINES-1:0] half_busy,
    input  wire [  ENGINES-1:0] running,
    input  wire [  ENGINES-1:0] next_half,
    input  wire [  ENGINES-1:0] loading_mask,
    input  wire                 place_due,
    input  wire [  ENGINES-1:0] line_candidate,
    input  wire [  ENGINES-1:0] replay_full,

    // dispatch
    output reg                open_valid,
    output reg [ENGINE_W-1:0] open_engine,
    output reg                open_half,
    output reg                open_first,
    output reg [         3:0] open_state,
    output reg [   SET_W-1:0] open_set,
    output reg [         9:0] open_data_end,
    output reg                open_codeword_last,
    output reg                open_length_error,
    output reg [         7:0] open_tag,
    output reg [ ENGINES-1:0] replay_mask,

    // window ready, with the history of window 0
    output reg                ready_valid,
    output reg [ENGINE_W-1:0] ready_engine,
    output reg                ready_half,
    output reg                ready_first,
    output reg [        15:0] ready_history,

    // pairs read by the engines
    input  wire [   ENGINES-1:0] lane_fetch,
    input  wire [ 3*ENGINES-1:0] lane_sub,
    input  wire [   ENGINES-1:0] lane_last,
    input  wire [   ENGINES-1:0] lane_started,
    output wire [ 32*ENGINES-1:0] lane_word,
    output wire [ 24*ENGINES-1:0] lane_prior,

    // sample buffer reads
    output wire [  1:0] rd_valid,
    output wire [  3:0] rd_slot,
    output wire [ 21:0] rd_word,
    input  wire [  1:0] rd_ready,
    input  wire [  1:0] rd_data_valid,
    input  wire [255:0] rd_data
);

  localparam STREAMS = 2;
  localparam WINDOW_W = 7;
  localparam WORD_W = 11;
  localparam ENTRY_W = 11;
  localparam LINE_W = 256;
  localparam PRIORS_W = 192;
  localparam LENGTH_W = 16;
  localparam WIDE_W = 18;
  localparam [9:0] DATA_END_FULL = 10'd576;
  localparam [WIDE_W-1:0] DATA_END_FULL_WIDE = 18'd576;

  // replay in progress
  reg active_reg;
  reg [LENGTH_W-1:0] length_reg;
  reg [SET_W-1:0] set_reg;
  reg [3:0] start_reg;
  reg [7:0] tag_reg;
  reg [1:0] slot_reg;
  reg [WINDOW_W-1:0] total_reg;
  reg [WINDOW_W-1:0] window_reg;
  reg settled_reg;

  // geometry of the next window, one cycle behind window_reg
  reg [9:0] next_data_end_reg;
  reg next_last_reg;
  reg [WORD_W-1:0] next_last_word_reg;
  reg [ENTRY_W-1:0] next_need_reg;

  wire [WIDE_W-1:0] window_base = {2'b00, window_reg, 9'd0};
  wire [WIDE_W-1:0] rel_end = {2'b00, length_reg} + 18'd64 - window_base;
  wire [9:0] data_end = (rel_end >= DATA_END_FULL_WIDE) ? DATA_END_FULL : rel_end[9:0];
  wire [9:0] sample_end = data_end + 10'd64 + {9'd0, data_end[0]};
  // absolute end bit, window w starts at 512w - 64
  wire [WIDE_W-1:0] end_bit = window_base + {8'd0, sample_end} - 18'd64;
  wire [WIDE_W-1:0] need_bits = (end_bit < {2'b00, length_reg}) ? end_bit : {2'b00, length_reg};
  wire [WIDE_W-1:0] need_entries = (need_bits + 18'd31) >> 5;
  wire [WIDE_W-1:0] last_word = (window_base + {8'd0, sample_end} - 18'd33) >> 5;

  // fields of the slot to replay
  reg [LENGTH_W-1:0] start_length;
  reg [SET_W-1:0] start_set;
  reg [3:0] start_state;
  integer choice;
  always @(*) begin
    start_length = slot_length[0+:16];
    start_set = slot_set[0+:SET_W];
    start_state = slot_start[0+:4];
    for (choice = 1; choice < 3; choice = choice + 1) begin
      if (replay_slot == choice[1:0]) begin
        start_length = slot_length[16*choice+:16];
        start_set = slot_set[SET_W*choice+:SET_W];
        start_state = slot_start[4*choice+:4];
      end
    end
  end

  wire [LENGTH_W-1:0] total_windows = (start_length + 16'd511) >> 9;

  // streams
  reg [STREAMS-1:0] stream_active_reg;
  reg [ENGINE_W-1:0] stream_engine_reg[0:STREAMS-1];
  reg [WINDOW_W-1:0] stream_window_reg[0:STREAMS-1];
  wire [STREAMS-1:0] stream_finish;

  // dispatch
  reg [ENGINES-1:0] candidate;
  reg [ENGINE_W-1:0] chosen;
  reg found;
  integer engine;
  always @(*) begin
    found  = 1'b0;
    chosen = {ENGINE_W{1'b0}};
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      candidate[engine] = !half_busy[2*engine] & !half_busy[2*engine+1] & !running[engine] &
          !loading_mask[engine] & !replay_full[engine] & !replay_mask[engine];
      if (candidate[engine]) begin
        found  = 1'b1;
        chosen = engine[ENGINE_W-1:0];
      end
    end
  end

  // another engine stays a line candidate
  reg [ENGINES-1:0] spare;
  integer other;
  always @(*) begin
    for (other = 0; other < ENGINES; other = other + 1) begin
      spare[other] = line_candidate[other] & (chosen != other[ENGINE_W-1:0]);
    end
  end
  wire line_kept = |spare;

  wire priors_loaded = next_last_reg ? prior_done :
      (prior_full | (prior_entries >= next_need_reg));
  wire stream_free = !(&stream_active_reg);
  wire free_stream = stream_active_reg[0];
  // no dispatch while a line window opens, which keeps the placement target out of this path
  wire dispatch = active_reg & settled_reg & (window_reg < total_reg) & priors_loaded &
      stream_free & found & line_kept & !place_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      length_reg <= {LENGTH_W{1'b0}};
      set_reg <= {SET_W{1'b0}};
      start_reg <= 4'd0;
      tag_reg <= 8'd0;
      slot_reg <= 2'd0;
      total_reg <= {WINDOW_W{1'b0}};
      window_reg <= {WINDOW_W{1'b0}};
      settled_reg <= 1'b0;
      next_data_end_reg <= DATA_END_FULL;
      next_last_reg <= 1'b0;
      next_last_word_reg <= {WORD_W{1'b0}};
      next_need_reg <= {ENTRY_W{1'b0}};
      replay_end <= 1'b0;
    end else begin
      next_data_end_reg <= data_end;
      next_last_reg <= (rel_end <= DATA_END_FULL_WIDE);
      next_last_word_reg <= last_word[WORD_W-1:0];
      next_need_reg <= need_entries[ENTRY_W-1:0];
      settled_reg <= !dispatch & !replay_start;
      replay_end <= 1'b0;
      if (replay_start) begin
        active_reg <= 1'b1;
        length_reg <= start_length;
        set_reg <= start_set;
        start_reg <= start_state;
        tag_reg <= replay_tag;
        slot_reg <= replay_slot;
        total_reg <= total_windows[WINDOW_W-1:0];
        window_reg <= {WINDOW_W{1'b0}};
      end else if (dispatch) begin
        window_reg <= window_reg + 1'b1;
      end else if (active_reg & (window_reg == total_reg) & !(|stream_active_reg)) begin
        active_reg <= 1'b0;
        replay_end <= 1'b1;
      end
    end
  end

  // dispatch commands
  always @(posedge clk) begin
    if (!rst_n) begin
      open_valid <= 1'b0;
      open_engine <= {ENGINE_W{1'b0}};
      open_half <= 1'b0;
      open_first <= 1'b0;
      open_state <= 4'd0;
      open_set <= {SET_W{1'b0}};
      open_data_end <= 10'd0;
      open_codeword_last <= 1'b0;
      open_length_error <= 1'b0;
      open_tag <= 8'd0;
      replay_mask <= {ENGINES{1'b0}};
    end else begin
      open_valid <= dispatch;
      if (dispatch) begin
        open_engine <= chosen;
        open_half <= next_half[chosen];
        open_first <= (window_reg == {WINDOW_W{1'b0}});
        open_state <= start_reg;
        open_set <= set_reg;
        open_data_end <= next_data_end_reg;
        open_codeword_last <= next_last_reg;
        open_length_error <= next_last_reg & prior_length_error;
        open_tag <= tag_reg;
      end
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        if (lane_started[engine]) begin
          replay_mask[engine] <= 1'b0;
        end
        if (dispatch & (chosen == engine[ENGINE_W-1:0])) begin
          replay_mask[engine] <= 1'b1;
        end
      end
    end
  end

  // the ring keeps every entry from the first one of the oldest window
  reg [WINDOW_W-1:0] oldest;
  integer stream;
  always @(*) begin
    oldest = window_reg;
    for (stream = 0; stream < STREAMS; stream = stream + 1) begin
      if (stream_active_reg[stream] & (stream_window_reg[stream] < oldest)) begin
        oldest = stream_window_reg[stream];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ring_base <= {ENTRY_W{1'b0}};
    end else if (replay_start | (oldest == {WINDOW_W{1'b0}})) begin
      ring_base <= {ENTRY_W{1'b0}};
    end else begin
      ring_base <= {oldest, 4'd0} - 11'd2;
    end
  end

  // granted word, its ring entry and the lanes below the codeword length
  reg grant_reg;
  reg [WORD_W-1:0] grant_word_reg;
  reg [WORD_W-1:0] grant_word;
  reg resp_word_zero_reg;
  reg resp_entry_valid_reg;
  reg [31:0] resp_keep_reg;
  wire [WIDE_W-1:0] grant_first_bit = {2'b00, grant_word_reg, 5'd0} - 18'd32;
  wire [WIDE_W-1:0] remaining = {2'b00, length_reg} - grant_first_bit;

  integer lane;
  always @(posedge clk) begin
    if (!rst_n) begin
      grant_reg <= 1'b0;
      grant_word_reg <= {WORD_W{1'b0}};
      resp_word_zero_reg <= 1'b0;
      resp_entry_valid_reg <= 1'b0;
      resp_keep_reg <= 32'd0;
    end else begin
      grant_reg <= |rd_ready;
      grant_word_reg <= grant_word;
      if (grant_reg) begin
        resp_word_zero_reg <= (grant_word_reg == {WORD_W{1'b0}});
        resp_entry_valid_reg <= ((grant_word_reg - 1'b1) < prior_entries) &
            (grant_word_reg != {WORD_W{1'b0}});
        for (lane = 0; lane < 32; lane = lane + 1) begin
          resp_keep_reg[lane] <= (grant_first_bit < {2'b00, length_reg}) &
              (remaining > lane[WIDE_W-1:0]);
        end
      end
    end
  end

  always @(*) begin
    ring_rd_en = grant_reg & (grant_word_reg != {WORD_W{1'b0}});
    ring_rd_entry = grant_word_reg[5:0] - 6'd1;
  end

  reg [PRIORS_W-1:0] resp_priors;
  always @(*) begin
    for (lane = 0; lane < 32; lane = lane + 1) begin
      resp_priors[lane*6+:6] = (resp_entry_valid_reg & resp_keep_reg[lane]) ?
          ring_rd_data[lane*6+:6] : 6'd0;
    end
  end

  wire unused_ok;
  assign unused_ok = &{1'b0, need_entries[WIDE_W-1:ENTRY_W], last_word[WIDE_W-1:WORD_W],
                       total_windows[LENGTH_W-1:WINDOW_W]};

  // per-stream reading
  wire [WORD_W-1:0] stream_request_word[0:STREAMS-1];
  wire [32*STREAMS-1:0] stream_word;
  wire [24*STREAMS-1:0] stream_prior;
  wire [STREAMS-1:0] stream_ready;
  wire [STREAMS-1:0] stream_serve;
  wire [STREAMS-1:0] stream_half;
  wire [STREAMS-1:0] stream_first;
  wire [16*STREAMS-1:0] stream_history;

  // one window made ready a cycle, the first stream first
  assign stream_serve = {stream_ready[1] & !stream_ready[0], stream_ready[0]};

  genvar s;
  generate
    for (s = 0; s < STREAMS; s = s + 1) begin : g_stream
      reg [WORD_W-1:0] request_reg;
      reg [WORD_W-1:0] last_reg;
      reg half_reg;
      reg first_reg;
      reg [1:0] inflight_reg;
      reg [1:0] count_reg;
      reg [LINE_W-1:0] head_samples_reg;
      reg [PRIORS_W-1:0] head_priors_reg;
      reg [LINE_W-1:0] next_samples_reg;
      reg [PRIORS_W-1:0] next_priors_reg;
      reg [15:0] history_reg;
      reg ready_sent_reg;
      reg [31:0] word_reg;
      reg [23:0] prior_reg;

      wire start = dispatch & (free_stream == s);
      wire [ENGINE_W-1:0] bound = stream_engine_reg[s];
      wire fetch = stream_active_reg[s] & lane_fetch[bound];
      reg [2:0] sub;
      integer select;
      always @(*) begin
        sub = lane_sub[0+:3];
        for (select = 1; select < ENGINES; select = select + 1) begin
          if (bound == select[ENGINE_W-1:0]) begin
            sub = lane_sub[3*select+:3];
          end
        end
      end
      wire [7:0] prior_lsb = {1'b0, sub, 4'd0} + {2'b00, sub, 3'd0};
      wire pop = fetch & (sub == 3'd7);
      wire response = rd_data_valid[s];
      wire push = response & !resp_word_zero_reg;
      wire granted = rd_ready[s];

      assign stream_finish[s] = stream_active_reg[s] & lane_last[bound];
      assign rd_valid[s] = stream_active_reg[s] & (request_reg <= last_reg) &
          ((count_reg + inflight_reg) < 2'd2);
      assign stream_request_word[s] = request_reg;
      assign rd_word[s*WORD_W+:WORD_W] = request_reg;
      assign rd_slot[s*2+:2] = slot_reg;

      wire [1:0] count_after = count_reg + {1'b0, push} - {1'b0, pop};
      wire [1:0] inflight_after = inflight_reg + {1'b0, granted} - {1'b0, response};

      always @(posedge clk) begin
        if (!rst_n) begin
          stream_active_reg[s] <= 1'b0;
          stream_engine_reg[s] <= {ENGINE_W{1'b0}};
          stream_window_reg[s] <= {WINDOW_W{1'b0}};
          request_reg <= {WORD_W{1'b0}};
          last_reg <= {WORD_W{1'b0}};
          half_reg <= 1'b0;
          first_reg <= 1'b0;
          inflight_reg <= 2'd0;
          count_reg <= 2'd0;
          history_reg <= 16'd0;
          ready_sent_reg <= 1'b0;
        end else begin
          if (start) begin
            stream_active_reg[s] <= 1'b1;
            stream_engine_reg[s] <= chosen;
            stream_window_reg[s] <= window_reg;
            request_reg <= (window_reg == {WINDOW_W{1'b0}}) ? {WORD_W{1'b0}} :
                {window_reg, 4'd0} - 11'd1;
            last_reg <= next_last_word_reg;
            half_reg <= next_half[chosen];
            first_reg <= (window_reg == {WINDOW_W{1'b0}});
            inflight_reg <= 2'd0;
            count_reg <= 2'd0;
            ready_sent_reg <= 1'b0;
          end else if (stream_finish[s]) begin
            stream_active_reg[s] <= 1'b0;
            count_reg <= 2'd0;
            inflight_reg <= 2'd0;
          end else begin
            if (granted) begin
              request_reg <= request_reg + 1'b1;
            end
            inflight_reg <= inflight_after;
            count_reg <= count_after;
            if (response & resp_word_zero_reg) begin
              history_reg <= rd_data[LINE_W-1:LINE_W-16];
            end
            if (stream_serve[s]) begin
              ready_sent_reg <= 1'b1;
            end
          end
        end
      end

      // two-word queue in front of the engine
      always @(posedge clk) begin
        if (pop) begin
          head_samples_reg <= next_samples_reg;
          head_priors_reg  <= next_priors_reg;
        end
        if (push) begin
          if ((count_reg == 2'd0) | ((count_reg == 2'd1) & pop)) begin
            head_samples_reg <= rd_data;
            head_priors_reg  <= resp_priors;
          end else begin
            next_samples_reg <= rd_data;
            next_priors_reg  <= resp_priors;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          word_reg  <= 32'd0;
          prior_reg <= 24'd0;
        end else if (fetch) begin
          word_reg  <= head_samples_reg[{sub, 5'd0}+:32];
          prior_reg <= head_priors_reg[prior_lsb+:24];
        end
      end

      assign stream_ready[s] = stream_active_reg[s] & !ready_sent_reg & (count_reg == 2'd2);
      assign stream_word[s*32+:32] = word_reg;
      assign stream_prior[s*24+:24] = prior_reg;
      assign stream_history[s*16+:16] = history_reg;
      assign stream_half[s] = half_reg;
      assign stream_first[s] = first_reg;
    end
  endgenerate

  always @(*) begin
    grant_word = rd_ready[1] ? stream_request_word[1] : stream_request_word[0];
  end

  // ready towards the lanes, one stream at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_valid <= 1'b0;
      ready_engine <= {ENGINE_W{1'b0}};
      ready_half <= 1'b0;
      ready_first <= 1'b0;
      ready_history <= 16'd0;
    end else begin
      ready_valid <= |stream_serve;
      if (stream_serve[0]) begin
        ready_engine <= stream_engine_reg[0];
        ready_half <= stream_half[0];
        ready_first <= stream_first[0];
        ready_history <= stream_history[15:0];
      end else if (stream_serve[1]) begin
        ready_engine <= stream_engine_reg[1];
        ready_half <= stream_half[1];
        ready_first <= stream_first[1];
        ready_history <= stream_history[31:16];
      end
    end
  end

  // lane data, from the stream bound to the engine
  genvar e;
  generate
    for (e = 0; e < ENGINES; e = e + 1) begin : g_lane
      wire use_second = stream_active_reg[1] & (stream_engine_reg[1] == e);
      assign lane_word[e*32+:32] = use_second ? stream_word[32+:32] : stream_word[0+:32];
      assign lane_prior[e*24+:24] = use_second ? stream_prior[24+:24] : stream_prior[0+:24];
    end
  endgenerate

endmodule
