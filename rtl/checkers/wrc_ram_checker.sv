module wrc_ram_checker #(
    parameter NAME     = "wrc_ram",
    parameter ONE_PORT = 0,
    parameter DEPTH    = 256,
    parameter ADDR_W   = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              rd_en,
    input logic              wr_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic [ADDR_W-1:0] wr_addr
);

  localparam logic [ADDR_W:0] LIMIT = DEPTH[ADDR_W:0];

  // a one-port ram takes one access a cycle
  if (ONE_PORT != 0) begin : g_one_port
    a_one_access :
    assert property (@(posedge clk) disable iff (!rst_n) !(rd_en && wr_en))
    else $error("%s: read and write in one cycle", NAME);
  end

  a_enables_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rd_en, wr_en}))
  else $error("%s: unknown enable", NAME);

  a_wr_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> !$isunknown(wr_addr))
  else $error("%s: unknown write address", NAME);

  a_rd_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !$isunknown(rd_addr))
  else $error("%s: unknown read address", NAME);

  a_wr_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_en |-> ({1'b0, wr_addr} < LIMIT))
  else $error("%s: write address %0d past depth %0d", NAME, wr_addr, DEPTH);

  a_rd_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> ({1'b0, rd_addr} < LIMIT))
  else $error("%s: read address %0d past depth %0d", NAME, rd_addr, DEPTH);

endmodule

bind wrc_ram_sp wrc_ram_checker #(
    .NAME    ("wrc_ram_sp"),
    .ONE_PORT(1),
    .DEPTH   (DEPTH),
    .ADDR_W  (ADDR_W)
) u_ram_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (rd_en),
    .wr_en  (wr_en),
    .rd_addr(addr),
    .wr_addr(addr)
);

bind wrc_ram_1r1w wrc_ram_checker #(
    .NAME    ("wrc_ram_1r1w"),
    .ONE_PORT(0),
    .DEPTH   (DEPTH),
    .ADDR_W  (ADDR_W)
) u_ram_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (rd_en),
    .wr_en  (wr_en),
    .rd_addr(rd_addr),
    .wr_addr(wr_addr)
);
