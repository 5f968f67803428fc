module wrc_scheduler #(
    parameter ENGINES      = 4,
    parameter ENGINE_W     = 2,
    parameter SET_W        = 4,
    parameter PAIRS_W      = 9,
    parameter BEATS_W      = 9,
    parameter BUFFER_BEATS = 256,
    parameter WINDOW_BEATS = 128
) (
    input wire clk,
    input wire rst_n,

    // engine state
    input wire [      2*ENGINES-1:0] half_busy,
    input wire [        ENGINES-1:0] next_half,
    input wire [        ENGINES-1:0] running,
    input wire [ENGINES*PAIRS_W-1:0] pairs_left,
    input wire [        ENGINES-1:0] loading_mask,
    input wire [        ENGINES-1:0] replay_mask,

    // placement of a line window
    input  wire [ BEATS_W-1:0] place_beats,
    input  wire                placing,
    output reg                 target_valid,
    output reg  [ENGINE_W-1:0] target_engine,
    output reg                 target_half,
    output reg  [ ENGINES-1:0] line_candidate,

    // line output space in beats, reserved on opening and returned as drained
    input wire                  reserve_valid,
    input wire [  ENGINE_W-1:0] reserve_engine,
    input wire [   BEATS_W-1:0] reserve_beats,
    input wire [           1:0] release_valid,
    input wire [2*ENGINE_W-1:0] release_engine,
    input wire [ 2*BEATS_W-1:0] release_beats,
    input wire [   ENGINES-1:0] line_pop,

    // replay output space in windows
    input  wire                replay_reserve_valid,
    input  wire [ENGINE_W-1:0] replay_reserve_engine,
    input  wire                replay_drain_valid,
    input  wire [ENGINE_W-1:0] replay_drain_engine,
    output reg  [ ENGINES-1:0] replay_full,

    // window starts, one table read a cycle
    input  wire [      ENGINES-1:0] start_request,
    input  wire [ENGINES*SET_W-1:0] start_set,
    output reg  [      ENGINES-1:0] start_grant,
    output reg                      table_read,
    output reg  [        SET_W-1:0] table_set
);

  localparam HOLD_W = 2;
  localparam [HOLD_W-1:0] HOLD_MAX = 2'd2;
  localparam [BEATS_W:0] ROOM_LIMIT = BUFFER_BEATS;
  localparam [BEATS_W:0] FULL_LIMIT = BUFFER_BEATS - WINDOW_BEATS;

  reg [ENGINES*BEATS_W-1:0] line_beats_reg;
  reg [ENGINES*BEATS_W-1:0] line_beats_next;
  reg [ENGINES*HOLD_W-1:0] replay_hold_reg;
  reg [ENGINES*HOLD_W-1:0] replay_hold_next;

  // reservation counts
  integer engine;
  integer port;
  reg [BEATS_W-1:0] beats;
  reg [HOLD_W-1:0] hold;
  always @(*) begin
    for (engine = 0; engine < ENGINES; engine = engine + 1) begin
      beats = line_beats_reg[engine*BEATS_W+:BEATS_W];
      if (reserve_valid & (reserve_engine == engine[ENGINE_W-1:0])) begin
        beats = beats + reserve_beats;
      end
      for (port = 0; port < 2; port = port + 1) begin
        if (release_valid[port] & (release_engine[port*ENGINE_W+:ENGINE_W] == engine[ENGINE_W-1:0])) begin
          beats = beats - release_beats[port*BEATS_W+:BEATS_W];
        end
      end
      if (line_pop[engine]) begin
        beats = beats - 1'b1;
      end
      line_beats_next[engine*BEATS_W+:BEATS_W] = beats;

      hold = replay_hold_reg[engine*HOLD_W+:HOLD_W];
      if (replay_reserve_valid & (replay_reserve_engine == engine[ENGINE_W-1:0])) begin
        hold = hold + 1'b1;
      end
      if (replay_drain_valid & (replay_drain_engine == engine[ENGINE_W-1:0])) begin
        hold = hold - 1'b1;
      end
      replay_hold_next[engine*HOLD_W+:HOLD_W] = hold;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      line_beats_reg  <= {(ENGINES * BEATS_W) {1'b0}};
      replay_hold_reg <= {(ENGINES * HOLD_W) {1'b0}};
    end else begin
      line_beats_reg  <= line_beats_next;
      replay_hold_reg <= replay_hold_next;
    end
  end

  // line candidates
  reg [ENGINES-1:0] usable;
  reg [ENGINES-1:0] empty;
  reg [ENGINES-1:0] queue;
  reg [ENGINES-1:0] room;
  reg [ENGINES-1:0] room_full;
  reg [BEATS_W-1:0] used;
  integer candidate;
  always @(*) begin
    for (candidate = 0; candidate < ENGINES; candidate = candidate + 1) begin
      used = line_beats_reg[candidate*BEATS_W+:BEATS_W];
      room[candidate] = ({1'b0, used} + {1'b0, place_beats}) <= ROOM_LIMIT;
      room_full[candidate] = {1'b0, used} <= FULL_LIMIT;
      usable[candidate] = !loading_mask[candidate] & !replay_mask[candidate];
      empty[candidate] = !half_busy[2*candidate] & !half_busy[2*candidate+1] &
          !running[candidate] & usable[candidate];
      queue[candidate] = running[candidate] & usable[candidate] &
          !(next_half[candidate] ? half_busy[2*candidate+1] : half_busy[2*candidate]);
      line_candidate[candidate] = (empty[candidate] | queue[candidate]) & room_full[candidate];
      replay_full[candidate] = (replay_hold_reg[candidate*HOLD_W+:HOLD_W] >= HOLD_MAX);
    end
  end

  // running candidate that ends first, the lowest-numbered one on a tie
  // every pair is compared at once to keep the choice one comparator deep
  reg [ENGINES-1:0] queue_room;
  reg [ENGINES-1:0] soonest;
  integer rival_engine;
  always @(*) begin
    queue_room = queue & room;
    for (candidate = 0; candidate < ENGINES; candidate = candidate + 1) begin
      soonest[candidate] = queue_room[candidate];
      for (rival_engine = 0; rival_engine < ENGINES; rival_engine = rival_engine + 1) begin
        if (rival_engine < candidate) begin
          if (queue_room[rival_engine] & (pairs_left[rival_engine*PAIRS_W+:PAIRS_W] <=
                                          pairs_left[candidate*PAIRS_W+:PAIRS_W])) begin
            soonest[candidate] = 1'b0;
          end
        end else if (rival_engine > candidate) begin
          if (queue_room[rival_engine] & (pairs_left[rival_engine*PAIRS_W+:PAIRS_W] <
                                          pairs_left[candidate*PAIRS_W+:PAIRS_W])) begin
            soonest[candidate] = 1'b0;
          end
        end
      end
    end
  end

  // a free engine first, then the running one that ends first
  always @(*) begin
    target_valid  = |soonest;
    target_engine = {ENGINE_W{1'b0}};
    for (candidate = 0; candidate < ENGINES; candidate = candidate + 1) begin
      if (soonest[candidate]) begin
        target_engine = candidate[ENGINE_W-1:0];
      end
    end
    for (candidate = ENGINES - 1; candidate >= 0; candidate = candidate - 1) begin
      if (empty[candidate] & room[candidate]) begin
        target_valid  = 1'b1;
        target_engine = candidate[ENGINE_W-1:0];
      end
    end
    target_half = next_half[target_engine];
  end

  // queued line windows and the order in which they were placed
  reg [ENGINES-1:0] queued_reg;
  reg [ENGINES*ENGINES-1:0] older_reg;
  wire queue_placed = placing & running[target_engine];
  integer row;
  integer column;
  always @(posedge clk) begin
    if (!rst_n) begin
      queued_reg <= {ENGINES{1'b0}};
      older_reg  <= {(ENGINES * ENGINES) {1'b0}};
    end else begin
      for (row = 0; row < ENGINES; row = row + 1) begin
        if (start_grant[row] | (!half_busy[2*row] & !half_busy[2*row+1] & !running[row])) begin
          queued_reg[row] <= 1'b0;
        end
        if (queue_placed & (target_engine == row[ENGINE_W-1:0])) begin
          queued_reg[row] <= 1'b1;
          for (column = 0; column < ENGINES; column = column + 1) begin
            older_reg[row*ENGINES+column] <= 1'b0;
            older_reg[column*ENGINES+row] <= (column != row);
          end
        end
      end
    end
  end

  // queued line windows first, the oldest of them, then the lowest engine
  wire [ENGINES-1:0] urgent = start_request & queued_reg;
  integer requester;
  integer rival;
  reg beaten;
  always @(*) begin
    beaten = 1'b0;
    start_grant = {ENGINES{1'b0}};
    for (requester = ENGINES - 1; requester >= 0; requester = requester - 1) begin
      if (start_request[requester]) begin
        start_grant = {ENGINES{1'b0}};
        start_grant[requester] = 1'b1;
      end
    end
    if (|urgent) begin
      start_grant = {ENGINES{1'b0}};
      for (requester = 0; requester < ENGINES; requester = requester + 1) begin
        beaten = 1'b0;
        for (rival = 0; rival < ENGINES; rival = rival + 1) begin
          if (urgent[rival] & older_reg[rival*ENGINES+requester]) begin
            beaten = 1'b1;
          end
        end
        if (urgent[requester] & !beaten) begin
          start_grant[requester] = 1'b1;
        end
      end
    end
  end

  integer granted;
  always @(posedge clk) begin
    if (!rst_n) begin
      table_read <= 1'b0;
      table_set  <= {SET_W{1'b0}};
    end else begin
      table_read <= |start_request;
      for (granted = 0; granted < ENGINES; granted = granted + 1) begin
        if (start_grant[granted]) begin
          table_set <= start_set[granted*SET_W+:SET_W];
        end
      end
    end
  end

endmodule
