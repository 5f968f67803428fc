// read data left undriven, the proof script makes it free in every cycle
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
endmodule
