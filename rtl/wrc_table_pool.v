module wrc_table_pool #(
    parameter ENGINES = 4,
    parameter SETS    = 16,
    parameter SET_W   = 4,
    parameter TABLE_W = 1152
) (
    input wire clk,
    input wire rst_n,

    // zone coefficients
    input wire [319:0] zone_np_p1,
    input wire [319:0] zone_np_p2,
    input wire [223:0] zone_np_var,

    // one set per sector
    output wire             alloc_ok,
    output reg  [SET_W-1:0] alloc_set,
    input  wire             take_valid,
    input  wire [SET_W-1:0] take_set,
    input  wire [      1:0] take_zone,
    input  wire [      7:0] take_g1,
    input  wire [      7:0] take_g2,
    input  wire             close_valid,
    input  wire [SET_W-1:0] close_set,

    // sets kept with the slots of the sample buffer
    input wire             pin_valid,
    input wire [SET_W-1:0] pin_set,
    input wire [ SETS-1:0] unpin_mask,

    // windows that use a set
    input wire                     ref_add_valid,
    input wire [        SET_W-1:0] ref_add_set,
    input wire                     ref_cancel_valid,
    input wire [        SET_W-1:0] ref_cancel_set,
    input wire [      ENGINES-1:0] ref_done_valid,
    input wire [ENGINES*SET_W-1:0] ref_done_set,

    // reads at window start
    output wire [         SETS-1:0] set_ready,
    input  wire [      ENGINES-1:0] start_grant,
    input  wire [ENGINES*SET_W-1:0] start_set,
    input  wire                     table_read,
    input  wire [        SET_W-1:0] table_set,
    output wire [      TABLE_W-1:0] table_data
);

  localparam REF_W = 4;
  localparam COEF_W = 80;
  localparam VAR_W = 56;
  localparam HALF_W = TABLE_W / 2;
  localparam WORD_ADDR_W = SET_W + 1;

  reg     [      SETS-1:0] used_reg;
  reg     [      SETS-1:0] open_reg;
  reg     [      SETS-1:0] ready_reg;
  reg     [      SETS-1:0] pinned_reg;
  reg     [SETS*REF_W-1:0] refs_reg;
  reg     [     SET_W-1:0] deriving_set_reg;
  reg                      write_high_reg;
  reg                      took_reg;
  reg     [     SET_W-1:0] took_set_reg;

  wire                     derive_done;
  wire    [   TABLE_W-1:0] derived;
  wire                     derive_busy;
  wire                     derive_ending;

  // lowest free set
  integer                  candidate;
  reg                      free_found;
  always @(*) begin
    free_found = 1'b0;
    alloc_set  = {SET_W{1'b0}};
    for (candidate = SETS - 1; candidate >= 0; candidate = candidate - 1) begin
      if (!used_reg[candidate]) begin
        free_found = 1'b1;
        alloc_set  = candidate[SET_W-1:0];
      end
    end
  end

  // a take follows alloc_ok by one cycle, so the derivation may still be in its last cycle
  assign alloc_ok = free_found & (!derive_busy | derive_ending) & !take_valid;

  // window references per set
  integer set;
  integer engine;
  reg [SETS*REF_W-1:0] refs_next;
  reg [REF_W-1:0] refs;
  always @(*) begin
    refs_next = refs_reg;
    for (set = 0; set < SETS; set = set + 1) begin
      refs = refs_reg[set*REF_W+:REF_W];
      if (ref_add_valid & (ref_add_set == set[SET_W-1:0])) begin
        refs = refs + 1'b1;
      end
      if (ref_cancel_valid & (ref_cancel_set == set[SET_W-1:0])) begin
        refs = refs - 1'b1;
      end
      for (engine = 0; engine < ENGINES; engine = engine + 1) begin
        if (ref_done_valid[engine] & (ref_done_set[engine*SET_W+:SET_W] == set[SET_W-1:0])) begin
          refs = refs - 1'b1;
        end
      end
      refs_next[set*REF_W+:REF_W] = refs;
    end
  end

  // a set is free once its sector ended and no window uses it
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      used_reg <= {SETS{1'b0}};
      open_reg <= {SETS{1'b0}};
      ready_reg <= {SETS{1'b0}};
      pinned_reg <= {SETS{1'b0}};
      refs_reg <= {(SETS * REF_W) {1'b0}};
      deriving_set_reg <= {SET_W{1'b0}};
      write_high_reg <= 1'b0;
      took_reg <= 1'b0;
    end else begin
      write_high_reg <= derive_done;
      took_reg <= take_valid;
      refs_reg <= refs_next;
      for (slot = 0; slot < SETS; slot = slot + 1) begin
        if (close_valid & (close_set == slot[SET_W-1:0])) begin
          open_reg[slot] <= 1'b0;
        end
        if (unpin_mask[slot]) begin
          pinned_reg[slot] <= 1'b0;
        end
        if (pin_valid & (pin_set == slot[SET_W-1:0])) begin
          pinned_reg[slot] <= 1'b1;
        end
        if (used_reg[slot] & !open_reg[slot] & ready_reg[slot] & !pinned_reg[slot] &
            (refs_reg[slot*REF_W+:REF_W] == {REF_W{1'b0}})) begin
          used_reg[slot]  <= 1'b0;
          ready_reg[slot] <= 1'b0;
        end
        if (take_valid & (take_set == slot[SET_W-1:0])) begin
          used_reg[slot]  <= 1'b1;
          open_reg[slot]  <= 1'b1;
          ready_reg[slot] <= 1'b0;
        end
      end

      // the deriving set follows the take one cycle late, so that a take in the done cycle
      // cannot move the high-half write of the previous set
      if (took_reg) begin
        deriving_set_reg <= took_set_reg;
      end
      if (derive_done) begin
        ready_reg[deriving_set_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_valid) begin
      took_set_reg <= take_set;
    end
  end

  // coefficients of the sector's zone
  reg [COEF_W-1:0] np_p1;
  reg [COEF_W-1:0] np_p2;
  reg [VAR_W-1:0] np_var;
  integer zone;
  always @(*) begin
    np_p1  = zone_np_p1[0+:COEF_W];
    np_p2  = zone_np_p2[0+:COEF_W];
    np_var = zone_np_var[0+:VAR_W];
    for (zone = 1; zone < 4; zone = zone + 1) begin
      if (take_zone == zone[1:0]) begin
        np_p1  = zone_np_p1[zone*COEF_W+:COEF_W];
        np_p2  = zone_np_p2[zone*COEF_W+:COEF_W];
        np_var = zone_np_var[zone*VAR_W+:VAR_W];
      end
    end
  end

  wrc_sova_tables #(
      .TABLE_W(TABLE_W)
  ) u_tables (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (take_valid),
      .busy     (derive_busy),
      .ending   (derive_ending),
      .done     (derive_done),
      .np_p1    (np_p1),
      .np_p2    (np_p2),
      .np_var   (np_var),
      .target_g1(take_g1),
      .target_g2(take_g2),
      .table_set(derived)
  );

  // set storage, two words a set
  reg     [WORD_ADDR_W-1:0] read_addr;
  reg     [      SET_W-1:0] granted_set;
  integer                   requester;
  always @(*) begin
    granted_set = {SET_W{1'b0}};
    for (requester = 0; requester < ENGINES; requester = requester + 1) begin
      if (start_grant[requester]) begin
        granted_set = start_set[requester*SET_W+:SET_W];
      end
    end
    if (table_read) begin
      read_addr = {table_set, 1'b1};
    end else begin
      read_addr = {granted_set, 1'b0};
    end
  end

  wire ram_write = derive_done | write_high_reg;
  wire [HALF_W-1:0] ram_write_data = write_high_reg ? derived[TABLE_W-1:HALF_W] :
      derived[HALF_W-1:0];
  wire [HALF_W-1:0] ram_read_data;
  reg [HALF_W-1:0] low_half_reg;

  wrc_ram_1r1w #(
      .DEPTH(2 * SETS),
      .WIDTH(HALF_W)
  ) u_sets (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ram_write),
      .wr_addr({deriving_set_reg, write_high_reg}),
      .wr_data(ram_write_data),
      .rd_en  (table_read | (|start_grant)),
      .rd_addr(read_addr),
      .rd_data(ram_read_data)
  );

  // low half read in the grant cycle, held for the cycle of the high half
  always @(posedge clk) begin
    low_half_reg <= ram_read_data;
  end

  // the read port is busy with the high half in the cycle after a grant
  assign set_ready  = ready_reg & {SETS{!table_read}};
  assign table_data = {ram_read_data, low_half_reg};

endmodule
