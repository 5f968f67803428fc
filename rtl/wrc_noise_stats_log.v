module wrc_noise_stats_log #(
    parameter WIDTH   = 24,
    parameter LOG_W   = 11,
    parameter INDEX_W = $clog2(WIDTH)
) (
    input  wire [WIDTH-1:0] value,
    output reg  [LOG_W-1:0] log_value
);

  localparam FRACTION_W = 5;

  // round(32 * log2(1 + (2f + 1) / 64))
  function [FRACTION_W:0] fraction_table;
    input [FRACTION_W-1:0] bits;
    begin
      case (bits)
        5'd0: fraction_table = 6'd1;
        5'd1: fraction_table = 6'd2;
        5'd2: fraction_table = 6'd3;
        5'd3: fraction_table = 6'd5;
        5'd4: fraction_table = 6'd6;
        5'd5: fraction_table = 6'd7;
        5'd6: fraction_table = 6'd9;
        5'd7: fraction_table = 6'd10;
        5'd8: fraction_table = 6'd11;
        5'd9: fraction_table = 6'd12;
        5'd10: fraction_table = 6'd13;
        5'd11: fraction_table = 6'd14;
        5'd12: fraction_table = 6'd15;
        5'd13: fraction_table = 6'd16;
        5'd14: fraction_table = 6'd17;
        5'd15: fraction_table = 6'd18;
        5'd16: fraction_table = 6'd19;
        5'd17: fraction_table = 6'd20;
        5'd18: fraction_table = 6'd21;
        5'd19: fraction_table = 6'd22;
        5'd20: fraction_table = 6'd23;
        5'd21: fraction_table = 6'd24;
        5'd22: fraction_table = 6'd25;
        5'd23: fraction_table = 6'd25;
        5'd24: fraction_table = 6'd26;
        5'd25: fraction_table = 6'd27;
        5'd26: fraction_table = 6'd28;
        5'd27: fraction_table = 6'd29;
        5'd28: fraction_table = 6'd29;
        5'd29: fraction_table = 6'd30;
        5'd30: fraction_table = 6'd31;
        default: fraction_table = 6'd32;
      endcase
    end
  endfunction

  integer                        position;
  reg     [         INDEX_W-1:0] leading;
  reg                            found;
  // only the five bits below the leading one are kept
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [WIDTH+FRACTION_W-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [      FRACTION_W-1:0] fraction;

  // leading one
  always @(*) begin
    leading = {INDEX_W{1'b0}};
    found   = 1'b0;
    for (position = 0; position < WIDTH; position = position + 1) begin
      if (value[position]) begin
        leading = position[INDEX_W-1:0];
        found   = 1'b1;
      end
    end
  end

  // five bits below the leading one, zero-filled
  always @(*) begin
    aligned   = {value, {FRACTION_W{1'b0}}} >> leading;
    fraction  = aligned[FRACTION_W-1:0];
    log_value = {LOG_W{1'b0}};
    if (found) begin
      log_value = ({{(LOG_W - INDEX_W) {1'b0}}, leading} << FRACTION_W) +
          {{(LOG_W - FRACTION_W - 1) {1'b0}}, fraction_table(fraction)};
    end
  end

endmodule
