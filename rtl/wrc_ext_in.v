module wrc_ext_in (
    input wire clk,
    input wire rst_n,

    // extrinsic stream
    input  wire        s_axis_ext_tvalid,
    output wire        s_axis_ext_tready,
    input  wire [31:0] s_axis_ext_tdata,
    input  wire [ 3:0] s_axis_ext_tkeep,
    input  wire        s_axis_ext_tlast,
    input  wire [15:0] s_axis_ext_tuser,

    // status
    output wire evt_ext_drop
);

  `include "wrc_defs.vh"

  // no slot is ever buffered until the sample buffer exists, so every packet
  // names a tag that is not buffered and is drained and dropped
  reg in_packet_reg;
  reg drop_reg;

  // ready follows the reset directly, so no beat is taken while it is low and
  // the first beat after it is taken in the first cycle
  wire ready = rst_n;
  wire beat  = s_axis_ext_tvalid & ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet_reg <= 1'b0;
      drop_reg      <= 1'b0;
    end else begin
      drop_reg  <= beat & ~in_packet_reg;
      if (beat) begin
        in_packet_reg <= ~s_axis_ext_tlast;
      end
    end
  end

  assign s_axis_ext_tready = ready;
  assign evt_ext_drop      = drop_reg;

  wire unused_ok;
  assign unused_ok = &{1'b0, s_axis_ext_tdata, s_axis_ext_tkeep, s_axis_ext_tuser};

endmodule
