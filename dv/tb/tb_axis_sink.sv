module tb_axis_sink #(
    parameter bit LINE = 1'b1
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        tvalid,
    output logic        tready,
    input  logic [31:0] tdata,
    input  logic [ 3:0] tkeep,
    input  logic        tlast,
    input  logic [15:0] tuser
);

  import "DPI-C" function void sp_top_llr_beat(
    input int data,
    input int keep,
    input int last,
    input int user
  );

  int unsigned stall_percent = 0;
  int unsigned beats = 0;

  initial begin
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 2;
    tready = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      beats++;
      if (LINE) sp_top_llr_beat(int'(tdata), int'(tkeep), int'(tlast), int'(tuser));
    end
    tready <= ($urandom % 100) >= stall_percent;
  end

endmodule
