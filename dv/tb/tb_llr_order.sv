module tb_llr_order #(
    parameter int STREAM = 0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tvalid,
    input logic        tready,
    input logic [ 3:0] tkeep,
    input logic        tlast,
    input logic [15:0] tuser
);

  import "DPI-C" function void rp_order_packet(
    input int stream,
    input int tag,
    input int bits,
    input int user
  );

  int unsigned bits = 0;
  int unsigned gaps = 0;
  logic [7:0] tag;
  bit         open = 1'b0;
  bit         closed_short = 1'b0;

  function automatic int kept(input logic [3:0] keep);
    return int'(keep[0]) + int'(keep[1]) + int'(keep[2]) + int'(keep[3]);
  endfunction

  // bits of a packet count up from 0 with no hole; the model matches the packet to its codeword and pass
  always @(posedge clk) begin
    if (!rst_n) begin
      open = 1'b0;
      bits = 0;
    end else if (tvalid && tready) begin
      if (!open) begin
        open = 1'b1;
        bits = 0;
        tag  = tuser[7:0];
      end
      if (closed_short) begin
        $error("stream %0d: beat after a short beat inside a packet of tag %0d", STREAM, tag);
        gaps++;
      end
      closed_short = !tlast && tkeep != 4'hf;
      bits += kept(tkeep);
      if (tlast) begin
        rp_order_packet(STREAM, int'(tag), int'(bits), int'(tuser));
        open = 1'b0;
        closed_short = 1'b0;
      end
    end
  end

endmodule
