module wrc_sample_buffer_slots #(
    parameter SLOTS   = 3,
    parameter SLOT_W  = 2,
    parameter SETS    = 16,
    parameter SET_W   = 4,
    parameter COUNT_W = 4
) (
    input wire clk,
    input wire rst_n,

    // sector boundaries of the framer stream
    input  wire                    sos_valid,
    input  wire [             7:0] sos_tag,
    input  wire [            15:0] sos_length,
    input  wire [             3:0] sos_start,
    input  wire                    eos_valid,
    input  wire                    eos_abort,
    output reg  [      SLOT_W-1:0] write_slot,
    output wire [     COUNT_W-1:0] write_count,

    // sector start of the next cycle
    input  wire                    ahead_valid,
    input  wire [             7:0] ahead_tag,

    // table set of the sector being written
    input  wire                    snap_valid,
    input  wire                    snap_ok,
    input  wire [       SET_W-1:0] snap_set,
    output reg                     pin_valid,
    output reg  [       SET_W-1:0] pin_set,
    output reg  [        SETS-1:0] unpin_mask,

    // line packets that lost beats, by the take of their sector
    input  wire                    overflow_valid,
    input  wire [      SLOT_W-1:0] overflow_slot,
    input  wire [     COUNT_W-1:0] overflow_count,

    // extrinsic requests
    input  wire                    lookup_valid,
    input  wire [             7:0] lookup_tag,
    output reg                     lookup_hit,
    output reg  [      SLOT_W-1:0] lookup_slot,
    output wire                    lookup_refused,
    input  wire                    reserve_clear,
    input  wire                    lock_valid,
    input  wire [      SLOT_W-1:0] lock_slot,
    input  wire                    unlock_valid,

    // table view
    output wire [    2*SLOTS-1:0] slot_state,
    output wire [      SLOTS-1:0] slot_locked,
    output wire [      SLOTS-1:0] slot_reserved,
    output wire [    2*SLOTS-1:0] slot_age,
    output wire [    8*SLOTS-1:0] slot_tag,
    output wire [   16*SLOTS-1:0] slot_length,
    output wire [    4*SLOTS-1:0] slot_start,
    output wire [SET_W*SLOTS-1:0] slot_set,
    output wire [      SLOTS-1:0] slot_superseded,

    output reg       evt_slot_lost,
    output reg [1:0] evt_not_replayable
);

  localparam [1:0] STATE_FREE = 2'd0;
  localparam [1:0] STATE_WRITING = 2'd1;
  localparam [1:0] STATE_READY = 2'd2;
  localparam [1:0] STATE_LOST = 2'd3;
  localparam [1:0] AGE_OLDEST = 2'd2;

  reg [1:0] state_reg[0:SLOTS-1];
  reg [1:0] state_next[0:SLOTS-1];
  reg [SLOTS-1:0] locked_reg;
  reg [SLOTS-1:0] locked_next;
  reg [SLOTS-1:0] reserved_reg;
  reg [SLOTS-1:0] reserved_next;
  reg [1:0] age_reg[0:SLOTS-1];
  reg [1:0] age_next[0:SLOTS-1];
  reg [7:0] tag_reg[0:SLOTS-1];
  reg [15:0] length_reg[0:SLOTS-1];
  reg [3:0] start_reg[0:SLOTS-1];
  reg [SET_W-1:0] set_reg[0:SLOTS-1];
  reg [SLOTS-1:0] has_set_reg;
  reg [SLOTS-1:0] has_set_next;
  reg [SLOTS-1:0] pinned_reg;
  reg [SLOTS-1:0] pinned_next;
  reg [SLOT_W-1:0] write_slot_reg;
  reg writing_reg;
  reg [COUNT_W-1:0] take_count_reg;
  reg [COUNT_W-1:0] count_reg[0:SLOTS-1];
  reg [SLOTS-1:0] ahead_match_reg;

  // replayable slots, the only ones a tag can name
  wire [SLOTS-1:0] live;
  wire [SLOTS-1:0] held = locked_reg | reserved_reg;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_view
      assign live[s] = (state_reg[s] == STATE_WRITING) | (state_reg[s] == STATE_READY);
      assign slot_state[2*s+:2] = state_reg[s];
      assign slot_age[2*s+:2] = age_reg[s];
      assign slot_tag[8*s+:8] = tag_reg[s];
      assign slot_length[16*s+:16] = length_reg[s];
      assign slot_start[4*s+:4] = start_reg[s];
      assign slot_set[SET_W*s+:SET_W] = set_reg[s];
    end
  endgenerate

  assign slot_locked   = locked_reg;
  assign slot_reserved = reserved_reg;

  // the tag compare of a sector start is made a cycle ahead, on the framer stream. the tags it
  // reads cannot change in between, because SOS words are never in consecutive cycles.
  wire [SLOTS-1:0] supersede = ahead_match_reg & live & {SLOTS{sos_valid}};

  // oldest slot that is not held, free slots first
  integer candidate;
  reg alloc_found;
  reg [SLOT_W-1:0] alloc_slot;
  reg alloc_free;
  always @(*) begin
    alloc_found = 1'b0;
    alloc_free = 1'b0;
    alloc_slot = {SLOT_W{1'b0}};
    for (candidate = SLOTS - 1; candidate >= 0; candidate = candidate - 1) begin
      if (!held[candidate] & (state_reg[candidate] != STATE_FREE) &
          (!alloc_found | (age_reg[candidate] >= age_reg[alloc_slot]))) begin
        alloc_found = 1'b1;
        alloc_slot  = candidate[SLOT_W-1:0];
      end
    end
    for (candidate = SLOTS - 1; candidate >= 0; candidate = candidate - 1) begin
      if (state_reg[candidate] == STATE_FREE) begin
        alloc_found = 1'b1;
        alloc_free  = 1'b1;
        alloc_slot  = candidate[SLOT_W-1:0];
      end
    end
  end

  // tag lookup
  always @(*) begin
    lookup_hit  = 1'b0;
    lookup_slot = {SLOT_W{1'b0}};
    for (candidate = 0; candidate < SLOTS; candidate = candidate + 1) begin
      if (live[candidate] & (tag_reg[candidate] == lookup_tag)) begin
        lookup_hit  = 1'b1;
        lookup_slot = candidate[SLOT_W-1:0];
      end
    end
  end

  // a sector start in the same cycle wins, and the lookup is repeated
  assign lookup_refused = sos_valid &
      ((lookup_hit & (alloc_slot == lookup_slot)) | (sos_tag == lookup_tag));

  integer slot;
  reg [1:0] lost_count;
  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      state_next[slot] = state_reg[slot];
      age_next[slot]   = age_reg[slot];
    end
    locked_next = locked_reg;
    reserved_next = reserved_reg;
    has_set_next = has_set_reg;
    lost_count = 2'd0;
    evt_slot_lost = 1'b0;

    // sector start
    if (sos_valid) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (slot[SLOT_W-1:0] == alloc_slot) begin
          state_next[slot] = STATE_WRITING;
          age_next[slot] = 2'd0;
          has_set_next[slot] = 1'b0;
          evt_slot_lost = (state_reg[slot] == STATE_READY);
        end else begin
          if ((state_reg[slot] != STATE_FREE) &
              (alloc_free | (age_reg[slot] < age_reg[alloc_slot])) & (age_reg[slot] != AGE_OLDEST)) begin
            age_next[slot] = age_reg[slot] + 1'b1;
          end
          if (supersede[slot]) begin
            state_next[slot] = STATE_LOST;
          end
        end
      end
    end

    // table set and end of the sector being written
    if (snap_valid & writing_reg) begin
      has_set_next[write_slot_reg] = snap_ok;
    end
    if (eos_valid & writing_reg & (state_reg[write_slot_reg] == STATE_WRITING)) begin
      state_next[write_slot_reg] = (eos_abort | !has_set_next[write_slot_reg]) ? STATE_LOST :
          STATE_READY;
    end

    // line overflow, only while the slot still holds the sector of the packet
    if (overflow_valid) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if ((slot[SLOT_W-1:0] == overflow_slot) & (count_reg[slot] == overflow_count) &
            !(sos_valid & (alloc_slot == slot[SLOT_W-1:0])) &
            ((state_next[slot] == STATE_WRITING) | (state_next[slot] == STATE_READY))) begin
          state_next[slot] = STATE_LOST;
        end
      end
    end

    // flags
    if (reserve_clear) begin
      reserved_next = {SLOTS{1'b0}};
    end
    if (lookup_valid & lookup_hit & !lookup_refused) begin
      reserved_next[lookup_slot] = 1'b1;
    end
    if (unlock_valid) begin
      locked_next = {SLOTS{1'b0}};
    end
    if (lock_valid) begin
      locked_next[lock_slot]   = 1'b1;
      reserved_next[lock_slot] = 1'b0;
    end

    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if ((state_next[slot] == STATE_LOST) & (state_reg[slot] != STATE_LOST)) begin
        lost_count = lost_count + 1'b1;
      end
    end
    evt_not_replayable = lost_count;
  end

  // a locked slot keeps its set until the replay lets go
  integer pin;
  always @(*) begin
    unpin_mask = {SETS{1'b0}};
    for (pin = 0; pin < SLOTS; pin = pin + 1) begin
      pinned_next[pin] = has_set_next[pin] & (locked_next[pin] | (state_next[pin] != STATE_LOST));
      if (pinned_reg[pin] & (!pinned_next[pin] | (sos_valid & (alloc_slot == pin[SLOT_W-1:0])))) begin
        unpin_mask[set_reg[pin]] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        state_reg[slot] <= STATE_FREE;
        age_reg[slot] <= 2'd0;
        tag_reg[slot] <= 8'd0;
        length_reg[slot] <= 16'd0;
        start_reg[slot] <= 4'd0;
        set_reg[slot] <= {SET_W{1'b0}};
        count_reg[slot] <= {COUNT_W{1'b0}};
      end
      take_count_reg <= {COUNT_W{1'b0}};
      ahead_match_reg <= {SLOTS{1'b0}};
      locked_reg <= {SLOTS{1'b0}};
      reserved_reg <= {SLOTS{1'b0}};
      has_set_reg <= {SLOTS{1'b0}};
      pinned_reg <= {SLOTS{1'b0}};
      write_slot_reg <= {SLOT_W{1'b0}};
      writing_reg <= 1'b0;
      pin_valid <= 1'b0;
      pin_set <= {SET_W{1'b0}};
    end else begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        state_reg[slot] <= state_next[slot];
        age_reg[slot]   <= age_next[slot];
      end
      locked_reg <= locked_next;
      reserved_reg <= reserved_next;
      has_set_reg <= has_set_next;
      pinned_reg <= pinned_next;
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        ahead_match_reg[slot] <= ahead_valid & (tag_reg[slot] == ahead_tag);
      end
      if (sos_valid) begin
        take_count_reg <= take_count_reg + 1'b1;
        count_reg[alloc_slot] <= take_count_reg;
        tag_reg[alloc_slot] <= sos_tag;
        length_reg[alloc_slot] <= sos_length;
        start_reg[alloc_slot] <= sos_start;
        write_slot_reg <= alloc_slot;
        writing_reg <= 1'b1;
      end else if (eos_valid) begin
        writing_reg <= 1'b0;
      end
      pin_valid <= snap_valid & snap_ok & writing_reg;
      if (snap_valid & writing_reg) begin
        set_reg[write_slot_reg] <= snap_set;
        pin_set <= snap_set;
      end
    end
  end

  always @(*) begin
    write_slot = sos_valid ? alloc_slot : write_slot_reg;
  end

  // replayable slots that the sector starting in this cycle makes not replayable
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_superseded
      assign slot_superseded[s] = supersede[s] & (alloc_slot != s[SLOT_W-1:0]);
    end
  endgenerate

  assign write_count = sos_valid ? take_count_reg : count_reg[write_slot_reg];

  wire unused_ok;
  assign unused_ok = &{1'b0, alloc_found};

endmodule
