module wrc_ext_in (
    input wire clk,
    input wire rst_n,

    // extrinsic stream
    input  wire        s_axis_ext_tvalid,
    output wire        s_axis_ext_tready,
    input  wire [31:0] s_axis_ext_tdata,
    input  wire [ 3:0] s_axis_ext_tkeep,
    input  wire        s_axis_ext_tlast,
    input  wire [15:0] s_axis_ext_tuser,

    // slot table
    output wire        lookup_valid,
    output wire [ 7:0] lookup_tag,
    input  wire        lookup_hit,
    input  wire [ 1:0] lookup_slot,
    input  wire        lookup_refused,
    output wire        reserve_clear,
    output wire        lock_valid,
    output wire [ 1:0] lock_slot,
    output wire        unlock_valid,
    input  wire [ 5:0] slot_state,
    input  wire [47:0] slot_length,
    input  wire [ 2:0] slot_superseded,

    // replay control
    output reg         replay_start,
    output reg  [ 1:0] replay_slot,
    output reg  [ 7:0] replay_tag,
    input  wire        replay_end,

    // prior ring
    input  wire [ 10:0] ring_base,
    input  wire         ring_rd_en,
    input  wire [  5:0] ring_rd_entry,
    output wire [191:0] ring_rd_data,
    output wire [ 10:0] prior_entries,
    output wire         prior_full,
    output wire         prior_done,
    output wire         prior_length_error,

    output reg        evt_ext_drop,
    output reg  [7:0] evt_ext_drop_tag,
    output reg        evt_ext_length,
    output reg  [7:0] evt_ext_length_tag,
    output wire       evt_replay_start,
    output wire [7:0] evt_replay_tag
);

  `include "wrc_defs.vh"

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] STATE_IDLE = 3'd0;
  localparam [STATE_W-1:0] STATE_LOOKUP = 3'd1;
  localparam [STATE_W-1:0] STATE_WAIT = 3'd2;
  localparam [STATE_W-1:0] STATE_LOAD = 3'd3;
  localparam [STATE_W-1:0] STATE_DRAIN = 3'd4;

  localparam [1:0] SLOT_WRITING = 2'd1;
  localparam [1:0] SLOT_READY = 2'd2;

  localparam BEAT_W = 14;
  localparam ENTRY_W = 11;
  localparam RING_DEPTH = 64;
  localparam RING_ADDR_W = 6;
  localparam BEAT_PRIORS_W = WRC_LANES * WRC_PRIOR_W;
  localparam ENTRY_BEATS = 8;
  localparam ENTRY_DATA_W = ENTRY_BEATS * BEAT_PRIORS_W;
  localparam signed [7:0] PRIOR_MAX = 8'sd31;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg ready_reg;
  reg ready_next;
  reg [7:0] tag_reg;
  reg [7:0] tag_next;
  reg [1:0] slot_reg;
  reg [1:0] slot_next;
  reg first_reg;
  reg first_next;
  reg loading_reg;

  // packet counters of the loading replay
  reg [BEAT_W-1:0] beat_reg;
  reg [BEAT_W-1:0] beat_next;
  reg [BEAT_W-1:0] expected_reg;
  reg [ENTRY_W-1:0] entries_reg;
  reg [ENTRY_W-1:0] entries_next;
  reg full_reg;
  reg full_next;
  reg done_reg;
  reg done_next;
  reg length_error_reg;
  reg length_error_next;
  reg [ENTRY_DATA_W-1:0] gather_reg;
  reg [ENTRY_DATA_W-1:0] gather_next;

  wire beat = s_axis_ext_tvalid & ready_reg;

  // state and length of the named slot
  reg [1:0] named_state;
  reg [15:0] named_length;
  reg named_superseded;
  integer choice;
  always @(*) begin
    named_state  = slot_state[0+:2];
    named_length = slot_length[0+:16];
    named_superseded = slot_superseded[0];
    for (choice = 1; choice < 3; choice = choice + 1) begin
      if (slot_reg == choice[1:0]) begin
        named_state  = slot_state[2*choice+:2];
        named_length = slot_length[16*choice+:16];
        named_superseded = slot_superseded[choice];
      end
    end
  end

  wire [15:0] expected_beats = (named_length + 16'd3) >> 2;

  // priors of the beat, saturated to 6 bits
  reg [BEAT_PRIORS_W-1:0] beat_priors;
  integer lane;
  reg signed [7:0] byte_value;
  always @(*) begin
    for (lane = 0; lane < WRC_LANES; lane = lane + 1) begin
      byte_value = $signed(s_axis_ext_tdata[lane*8+:8]);
      if (byte_value > PRIOR_MAX) begin
        beat_priors[lane*WRC_PRIOR_W+:WRC_PRIOR_W] = 6'sd31;
      end else if (byte_value < -PRIOR_MAX) begin
        beat_priors[lane*WRC_PRIOR_W+:WRC_PRIOR_W] = -6'sd31;
      end else begin
        beat_priors[lane*WRC_PRIOR_W+:WRC_PRIOR_W] = byte_value[WRC_PRIOR_W-1:0];
      end
    end
  end

  wire [BEAT_W-1:0] beat_after = beat_reg + 1'b1;
  wire useful = (beat_reg < expected_reg);
  wire entry_end = useful & ((beat_reg[2:0] == 3'd7) | (beat_after == expected_reg) |
      s_axis_ext_tlast);
  wire [ENTRY_W-1:0] ring_limit = ring_base + RING_DEPTH[ENTRY_W-1:0];

  // priors placed into the entry being gathered
  reg [ENTRY_DATA_W-1:0] placed;
  integer slot_lane;
  always @(*) begin
    placed = gather_reg;
    for (slot_lane = 0; slot_lane < ENTRY_BEATS; slot_lane = slot_lane + 1) begin
      if (beat_reg[2:0] == slot_lane[2:0]) begin
        placed[slot_lane*BEAT_PRIORS_W+:BEAT_PRIORS_W] = beat_priors;
      end
    end
  end

  reg start_now;
  reg lookup_now;
  reg reserve_clear_now;
  reg lock_now;
  reg drop_now;
  reg length_now;
  reg ring_write;
  reg [BEAT_W-1:0] next_beat;

  always @(*) begin
    state_next = state_reg;
    ready_next = 1'b0;
    tag_next = tag_reg;
    slot_next = slot_reg;
    first_next = first_reg;
    beat_next = beat_reg;
    entries_next = entries_reg;
    full_next = full_reg;
    done_next = done_reg;
    length_error_next = length_error_reg;
    gather_next = gather_reg;
    lookup_now = 1'b0;
    reserve_clear_now = 1'b0;
    lock_now = 1'b0;
    drop_now = 1'b0;
    length_now = 1'b0;
    ring_write = 1'b0;
    start_now = 1'b0;
    next_beat = beat_reg;

    case (state_reg)
      STATE_IDLE: begin
        if (s_axis_ext_tvalid) begin
          tag_next   = s_axis_ext_tuser[WRC_TUSER_TAG_LSB+:WRC_TAG_W];
          state_next = STATE_LOOKUP;
        end
      end

      STATE_LOOKUP: begin
        lookup_now = 1'b1;
        if (!lookup_refused) begin
          if (lookup_hit) begin
            slot_next  = lookup_slot;
            state_next = STATE_WAIT;
          end else begin
            first_next = 1'b1;
            ready_next = 1'b1;
            state_next = STATE_DRAIN;
          end
        end
      end

      // a sector of the same tag starting in this cycle counts as having superseded the slot
      STATE_WAIT: begin
        if (!loading_reg & (named_state != SLOT_WRITING)) begin
          if ((named_state == SLOT_READY) & !named_superseded) begin
            lock_now = 1'b1;
            start_now = 1'b1;
            beat_next = {BEAT_W{1'b0}};
            entries_next = {ENTRY_W{1'b0}};
            full_next = 1'b0;
            done_next = 1'b0;
            length_error_next = 1'b0;
            gather_next = {ENTRY_DATA_W{1'b0}};
            ready_next = 1'b1;
            state_next = STATE_LOAD;
          end else begin
            reserve_clear_now = 1'b1;
            first_next = 1'b1;
            ready_next = 1'b1;
            state_next = STATE_DRAIN;
          end
        end
      end

      STATE_LOAD: begin
        if (beat) begin
          beat_next = useful ? beat_after : beat_reg;
          next_beat = beat_next;
          if (useful) begin
            gather_next = placed;
            if (beat_after == expected_reg) begin
              full_next = 1'b1;
            end
          end else begin
            length_error_next = 1'b1;
          end
          if (entry_end) begin
            ring_write = 1'b1;
            entries_next = beat_reg[BEAT_W-1:3] + 1'b1;
            gather_next = {ENTRY_DATA_W{1'b0}};
          end
          if (s_axis_ext_tlast) begin
            if (beat_after != expected_reg) begin
              length_error_next = 1'b1;
            end
            length_now = length_error_next;
            done_next = 1'b1;
            full_next = 1'b1;
            state_next = STATE_IDLE;
          end
        end
        if (state_next == STATE_LOAD) begin
          ready_next = (next_beat >= expected_reg) |
              (next_beat[BEAT_W-1:3] < ring_limit);
        end
      end

      STATE_DRAIN: begin
        ready_next = 1'b1;
        if (beat) begin
          first_next = 1'b0;
          drop_now = first_reg;
          if (s_axis_ext_tlast) begin
            ready_next = 1'b0;
            state_next = STATE_IDLE;
          end
        end
      end

      default: state_next = STATE_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      ready_reg <= 1'b0;
      tag_reg <= 8'd0;
      slot_reg <= 2'd0;
      first_reg <= 1'b0;
      loading_reg <= 1'b0;
      beat_reg <= {BEAT_W{1'b0}};
      expected_reg <= {BEAT_W{1'b0}};
      entries_reg <= {ENTRY_W{1'b0}};
      full_reg <= 1'b0;
      done_reg <= 1'b0;
      length_error_reg <= 1'b0;
      gather_reg <= {ENTRY_DATA_W{1'b0}};
      replay_start <= 1'b0;
      replay_slot <= 2'd0;
      replay_tag <= 8'd0;
      evt_ext_drop <= 1'b0;
      evt_ext_drop_tag <= 8'd0;
      evt_ext_length <= 1'b0;
      evt_ext_length_tag <= 8'd0;
    end else begin
      state_reg <= state_next;
      ready_reg <= ready_next;
      tag_reg <= tag_next;
      slot_reg <= slot_next;
      first_reg <= first_next;
      beat_reg <= beat_next;
      entries_reg <= entries_next;
      full_reg <= full_next;
      done_reg <= done_next;
      length_error_reg <= length_error_next;
      gather_reg <= gather_next;
      replay_start <= start_now;
      if (start_now) begin
        loading_reg <= 1'b1;
        replay_slot <= slot_reg;
        replay_tag <= tag_reg;
        expected_reg <= expected_beats[BEAT_W-1:0];
      end else if (replay_end) begin
        loading_reg <= 1'b0;
      end
      evt_ext_drop <= drop_now;
      if (drop_now) begin
        evt_ext_drop_tag <= tag_reg;
      end
      evt_ext_length <= length_now;
      if (length_now) begin
        evt_ext_length_tag <= tag_reg;
      end
    end
  end

  // tready is a plain register, so a beat can still be taken in the first cycle of a reset.
  // that beat belongs to the packet the reset abandons and changes nothing after the release.
  assign s_axis_ext_tready = ready_reg;
  assign lookup_valid = lookup_now;
  assign lookup_tag = tag_reg;
  assign reserve_clear = reserve_clear_now;
  assign lock_valid = lock_now;
  assign lock_slot = slot_reg;
  assign unlock_valid = replay_end;
  assign evt_replay_start = replay_start;
  assign evt_replay_tag = replay_tag;

  assign prior_entries = entries_reg;
  assign prior_full = full_reg;
  assign prior_done = done_reg;
  assign prior_length_error = length_error_reg;

  // prior ring, entry k at k mod 64
  wrc_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH(ENTRY_DATA_W)
  ) u_ring (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ring_write),
      .wr_addr(beat_reg[3+:RING_ADDR_W]),
      .wr_data(placed),
      .rd_en  (ring_rd_en),
      .rd_addr(ring_rd_entry),
      .rd_data(ring_rd_data)
  );

  wire unused_ok;
  assign unused_ok = &{1'b0, s_axis_ext_tkeep, expected_beats[15:BEAT_W], s_axis_ext_tuser[WRC_TUSER_W-1:WRC_TAG_W]};

endmodule
