module wrc_ram_1r1w #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = $clog2(DEPTH)
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  localparam FLOP_MAX_BITS = 4096;
  localparam MACRO_KINDS = 3;
  localparam MACRO_HALO_AREA = 100000;

  // macro table, area in 0.001 um2 from the liberty files
  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 128;
        1: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 275188;
        1: macro_area = 229324;
        default: macro_area = 82413;
      endcase
    end
  endfunction

  function integer macro_count;
    input integer kind;
    begin
      macro_count = ((DEPTH + macro_depth(kind) - 1) / macro_depth(kind)) *
          ((WIDTH + macro_width(kind) - 1) / macro_width(kind));
    end
  endfunction

  // cheapest tiling, counting a placement halo per instance
  function integer best_kind;
    input integer kinds;
    integer kind;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = macro_count(0) * (macro_area(0) + MACRO_HALO_AREA);
      for (kind = 1; kind < kinds; kind = kind + 1) begin
        cost = macro_count(kind) * (macro_area(kind) + MACRO_HALO_AREA);
        if (cost < best_cost) begin
          best_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

  localparam USE_FLOPS = (DEPTH * WIDTH <= FLOP_MAX_BITS);
  localparam KIND = best_kind(MACRO_KINDS);
  localparam MACRO_DEPTH = macro_depth(KIND);
  localparam MACRO_WIDTH = macro_width(KIND);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam WIDE_W = COLS * MACRO_WIDTH;
  localparam EXT_W = MACRO_ADDR_W + ROW_W;

  // no access while in reset
  wire rd_act = rd_en & rst_n;
  wire wr_act = wr_en & rst_n;

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_act) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_act) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [EXT_W-1:0] wr_addr_ext;
      wire [EXT_W-1:0] rd_addr_ext;
      wire [MACRO_ADDR_W-1:0] macro_wr_addr = wr_addr_ext[MACRO_ADDR_W-1:0];
      wire [MACRO_ADDR_W-1:0] macro_rd_addr = rd_addr_ext[MACRO_ADDR_W-1:0];
      wire [ROW_W-1:0] wr_row = wr_addr_ext[MACRO_ADDR_W+:ROW_W];
      wire [ROW_W-1:0] rd_row = rd_addr_ext[MACRO_ADDR_W+:ROW_W];
      wire [WIDE_W-1:0] wr_data_wide;
      wire [WIDE_W-1:0] row_rd_data[0:ROWS-1];
      // the pad bits of the last macro column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [WIDE_W-1:0] rd_row_data;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [ROW_W-1:0] rd_row_reg;

      if (EXT_W > ADDR_W) begin : g_addr_pad
        assign wr_addr_ext = {{(EXT_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_addr_ext = {{(EXT_W - ADDR_W) {1'b0}}, rd_addr};
      end else begin : g_addr_nopad
        assign wr_addr_ext = wr_addr;
        assign rd_addr_ext = rd_addr;
      end

      if (WIDE_W > WIDTH) begin : g_pad
        assign wr_data_wide = {{(WIDE_W - WIDTH) {1'b0}}, wr_data};
      end else begin : g_nopad
        assign wr_data_wide = wr_data;
      end

      // read row select
      always @(posedge clk) begin
        if (rd_act) begin
          rd_row_reg <= rd_row;
        end
      end

      assign rd_row_data = row_rd_data[rd_row_reg];
      assign rd_data = rd_row_data[WIDTH-1:0];

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire [WIDE_W-1:0] rd_wide;
        wire wen = wr_act & (wr_row == r);
        wire ren = rd_act & (rd_row == r);
        for (c = 0; c < COLS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] tile_wd = wr_data_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
          wire [MACRO_WIDTH-1:0] tile_rd;
          if (KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (wen),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wd),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (ren),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd)
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (wen),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wd),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (ren),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (wen),
                .waddr_in (macro_wr_addr),
                .wdata_in (tile_wd),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .rclk     (clk),
                .ren_in   (ren),
                .raddr_in (macro_rd_addr),
                .rdata_out(tile_rd)
            );
          end
          assign rd_wide[c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rd;
        end

        assign row_rd_data[r] = rd_wide;
      end
    end
  endgenerate

endmodule
