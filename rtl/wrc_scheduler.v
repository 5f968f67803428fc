module wrc_scheduler #(
    parameter ENGINES  = 4,
    parameter ENGINE_W = 2,
    parameter SET_W    = 4
) (
    input wire clk,
    input wire rst_n,

    // engine state
    input wire [2*ENGINES-1:0] half_busy,
    input wire [  ENGINES-1:0] next_half,
    input wire [  ENGINES-1:0] running,
    input wire [  ENGINES-1:0] loading_mask,
    input wire [  ENGINES-1:0] replay_mask,

    // placement of a line window
    output reg                target_valid,
    output reg [ENGINE_W-1:0] target_engine,
    output reg                target_half,

    // output reservations, one per placed window until it drains
    input wire                  reserve_valid,
    input wire                  reserve_context,
    input wire [  ENGINE_W-1:0] reserve_engine,
    input wire                  release_valid,
    input wire                  release_context,
    input wire [  ENGINE_W-1:0] release_engine,
    input wire [           1:0] drain_valid,
    input wire [2*ENGINE_W-1:0] drain_engine,
    input wire                  replay_reserve_valid,
    input wire [  ENGINE_W-1:0] replay_reserve_engine,
    output reg [   ENGINES-1:0] replay_full,

    // window starts, one table read a cycle
    input  wire [      ENGINES-1:0] start_request,
    input  wire [ENGINES*SET_W-1:0] start_set,
    output reg  [      ENGINES-1:0] start_grant,
    output reg                      table_read,
    output reg  [        SET_W-1:0] table_set
);

  localparam CONTEXTS = 2;
  localparam HOLD_W = 2;
  localparam [HOLD_W-1:0] HOLD_MAX = 2'd2;

  reg [CONTEXTS*ENGINES*HOLD_W-1:0] hold_reg;
  reg [CONTEXTS*ENGINES*HOLD_W-1:0] hold_next;

  // reservation counts
  integer ctx;
  integer engine;
  reg [HOLD_W-1:0] hold;
  always @(*) begin
    hold_next = hold_reg;
    for (ctx = 0; ctx < CONTEXTS; ctx = ctx + 1) begin
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        hold = hold_reg[(ctx*ENGINES+engine)*HOLD_W+:HOLD_W];
        if (reserve_valid & (reserve_context == ctx[0]) &
            (reserve_engine == engine[ENGINE_W-1:0])) begin
          hold = hold + 1'b1;
        end
        if (release_valid & (release_context == ctx[0]) &
            (release_engine == engine[ENGINE_W-1:0])) begin
          hold = hold - 1'b1;
        end
        if (drain_valid[ctx] & (drain_engine[ctx*ENGINE_W+:ENGINE_W] == engine[ENGINE_W-1:0])) begin
          hold = hold - 1'b1;
        end
        if (replay_reserve_valid & (ctx == 1) & (replay_reserve_engine == engine[ENGINE_W-1:0])) begin
          hold = hold + 1'b1;
        end
        hold_next[(ctx*ENGINES+engine)*HOLD_W+:HOLD_W] = hold;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg <= {(CONTEXTS * ENGINES * HOLD_W) {1'b0}};
    end else begin
      hold_reg <= hold_next;
    end
  end

  // a free engine first, then one whose other half is free
  reg [ENGINES-1:0] empty;
  reg [ENGINES-1:0] queue;
  integer candidate;
  always @(*) begin
    for (candidate = 0; candidate < ENGINES; candidate = candidate + 1) begin
      empty[candidate] = !half_busy[2*candidate] & !half_busy[2*candidate+1] &
          !loading_mask[candidate] & !replay_mask[candidate] &
          (hold_reg[candidate*HOLD_W+:HOLD_W] < HOLD_MAX);
      replay_full[candidate] = (hold_reg[(ENGINES+candidate)*HOLD_W+:HOLD_W] >= HOLD_MAX);
      queue[candidate] = running[candidate] & !replay_mask[candidate] &
          !(next_half[candidate] ? half_busy[2*candidate+1] : half_busy[2*candidate]) &
          !loading_mask[candidate] &
          (hold_reg[candidate*HOLD_W+:HOLD_W] < HOLD_MAX);
    end

    target_valid  = 1'b0;
    target_engine = {ENGINE_W{1'b0}};
    for (candidate = ENGINES - 1; candidate >= 0; candidate = candidate - 1) begin
      if (queue[candidate]) begin
        target_valid  = 1'b1;
        target_engine = candidate[ENGINE_W-1:0];
      end
    end
    for (candidate = ENGINES - 1; candidate >= 0; candidate = candidate - 1) begin
      if (empty[candidate]) begin
        target_valid  = 1'b1;
        target_engine = candidate[ENGINE_W-1:0];
      end
    end
    target_half = next_half[target_engine];
  end

  // lowest engine wins the table port
  integer requester;
  always @(*) begin
    start_grant = {ENGINES{1'b0}};
    for (requester = ENGINES - 1; requester >= 0; requester = requester - 1) begin
      if (start_request[requester]) begin
        start_grant = {ENGINES{1'b0}};
        start_grant[requester] = 1'b1;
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
