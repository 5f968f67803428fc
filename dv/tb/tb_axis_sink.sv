module tb_axis_sink #(
    parameter bit    LINE      = 1'b1,
    parameter string STALL_ARG = "stall"
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        hold,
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
  int unsigned burst_max = 0;
  int unsigned burst_left = 0;
  logic        ready;

  // a hold from the decoder model keeps tready low on top of the random stalls
  assign tready = ready && !hold;

  // +<arg>_burst=n adds a stall of up to n cycles in about one cycle of 500
  initial begin
    string rate_format;
    string burst_format;
    rate_format  = {STALL_ARG, "=%d"};
    burst_format = {STALL_ARG, "_burst=%d"};
    if (!$value$plusargs(rate_format, stall_percent)) stall_percent = 2;
    void'($value$plusargs(burst_format, burst_max));
    ready = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && tvalid && tready) begin
      beats++;
      if (LINE) sp_top_llr_beat(int'(tdata), int'(tkeep), int'(tlast), int'(tuser));
    end
    if (burst_left == 0 && burst_max > 0 && ($urandom % 500) == 0) burst_left = $urandom_range(burst_max, 1);
    if (burst_left > 0) burst_left--;
    ready <= burst_left == 0 && ($urandom % 100) >= stall_percent;
  end

endmodule
