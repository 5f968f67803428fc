module wrc_noise_stats_estimate #(
    parameter BOUND_W = 27
) (
    input wire clk,
    input wire rst_n,

    // sector judged a cycle ahead of its report
    input wire [1:0] bound_zone,
    input wire [3:0] bound_margin,
    input wire [2:0] bound_epoch,

    // sector reported now, and its status a cycle later
    input wire        report_now,
    input wire [ 1:0] report_zone,
    input wire [ 2:0] report_epoch,
    input wire        stat_valid,
    input wire [15:0] stat_snr,
    input wire [16:0] stat_bits,

    output reg               report_check,
    output reg [BOUND_W-1:0] report_bound,
    output reg [        1:0] stat_zone
);

  localparam ZONES = 4;
  localparam ZONE_W = 2;
  localparam SNR_W = 16;
  localparam MARGIN_W = 4;
  localparam EPOCH_W = 3;

  reg [SNR_W-1:0] estimate_reg[0:ZONES-1];
  reg [EPOCH_W-1:0] estimate_epoch_reg[0:ZONES-1];
  reg [ZONES-1:0] known_reg;
  reg [EPOCH_W-1:0] report_epoch_reg;

  wire [SNR_W-1:0] bound_estimate = estimate_reg[bound_zone];
  wire bound_holds = known_reg[bound_zone] && (estimate_epoch_reg[bound_zone] == bound_epoch);

  // records below the estimate by more than the margin are withheld
  always @(posedge clk) begin
    report_check <= bound_holds && (bound_margin != {MARGIN_W{1'b0}});
    report_bound <= {bound_estimate[SNR_W-1], bound_estimate, 10'd0} -
        {{(BOUND_W - MARGIN_W - 13) {1'b0}}, bound_margin, 13'd0} - 27'd512;
    if (report_now) begin
      stat_zone <= report_zone;
      report_epoch_reg <= report_epoch;
    end
  end

  // an estimate of an older epoch is replaced, not followed
  wire [ZONE_W-1:0] zone = stat_zone;
  wire [SNR_W-1:0] report_estimate = estimate_reg[zone];
  wire report_holds = known_reg[zone] && (estimate_epoch_reg[zone] == report_epoch_reg);
  wire [SNR_W:0] estimate_error = {stat_snr[SNR_W-1], stat_snr} -
      {report_estimate[SNR_W-1], report_estimate};
  wire [SNR_W-1:0] estimate_step = {estimate_error[SNR_W], estimate_error[SNR_W:2]};
  wire [SNR_W-1:0] estimate_next = report_estimate + estimate_step;
  wire estimate_load = stat_valid && (stat_bits != 17'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= {ZONES{1'b0}};
    end else if (estimate_load) begin
      known_reg[zone] <= 1'b1;
    end
  end

  // an estimate is read only once its zone is known, so it needs no reset
  always @(posedge clk) begin
    if (estimate_load) begin
      estimate_reg[zone] <= report_holds ? estimate_next : stat_snr;
      estimate_epoch_reg[zone] <= report_epoch_reg;
    end
  end

endmodule
