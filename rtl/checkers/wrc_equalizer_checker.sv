module wrc_equalizer_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        al_valid,
    input logic [21:0] al_sb,
    input logic        eq_valid,
    input logic [31:0] eq_data,
    input logic [ 3:0] eq_dec,
    input logic [43:0] eq_error,
    input logic [21:0] eq_sb,
    input logic [35:0] eq_desc,
    input logic        wb_valid,
    input logic        evt_saturation
);

  localparam int LATENCY = 6;
  localparam logic [2:0] SETTLED = 3'd6;

  logic [2:0] settled_reg;
  logic       in_sector_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_reg   <= '0;
      in_sector_reg <= 1'b0;
    end else begin
      if (settled_reg != SETTLED) settled_reg <= settled_reg + 1'b1;
      if (al_valid && al_sb[0]) in_sector_reg <= !al_sb[1];
      else if (al_valid && al_sb[1]) in_sector_reg <= 1'b0;
    end
  end

  // input markers
  a_sos_closed :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid && al_sb[0] |-> !in_sector_reg)
  else $error("wrc_equalizer: SOS before the previous sector's EOS");

  a_eos_open :
  assert property (@(posedge clk) disable iff (!rst_n) al_valid && al_sb[1] && !al_sb[0] |-> in_sector_reg)
  else $error("wrc_equalizer: EOS outside a sector");

  // fixed latency
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg == SETTLED |-> eq_valid == $past(
      al_valid, LATENCY
  ))
  else $error("wrc_equalizer: eq word not %0d cycles after its al word", LATENCY);

  a_sideband_follows :
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg == SETTLED && eq_valid |->
                   eq_sb == ($past(
      al_sb, LATENCY
  ) & 22'h3ffe03))
  else $error("wrc_equalizer: sideband changed on its way through");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) eq_valid |-> !$isunknown(
      {eq_data, eq_dec, eq_error, eq_sb, eq_desc}
  ))
  else $error("wrc_equalizer: unknown bits on a valid eq word");

  a_desc_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n) eq_valid |-> eq_desc[35:16] == '0)
  else $error("wrc_equalizer: eq_desc carries bits above the target");

  a_saturation_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) evt_saturation |-> eq_valid)
  else $error("wrc_equalizer: saturation event without a word");

  a_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid == $past(al_valid && al_sb[1]))
  else $error("wrc_equalizer: write-back not in the cycle after EOS");

  // erased lanes decide 0 with no error
  for (genvar lane = 0; lane < 4; lane++) begin : g_lane
    a_erased_lane :
    assert property (@(posedge clk) disable iff (!rst_n) eq_valid && eq_data[8*lane+:8] == 8'h80 |->
                     !eq_dec[lane] && eq_error[11*lane+:11] == '0)
    else $error("wrc_equalizer: erased lane %0d with a decision or an error", lane);
  end

endmodule

bind wrc_equalizer wrc_equalizer_checker u_equalizer_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .al_valid      (al_valid),
    .al_sb         (al_sb),
    .eq_valid      (eq_valid),
    .eq_data       (eq_data),
    .eq_dec        (eq_dec),
    .eq_error      (eq_error),
    .eq_sb         (eq_sb),
    .eq_desc       (eq_desc),
    .wb_valid      (wb_valid),
    .evt_saturation(evt_saturation)
);
