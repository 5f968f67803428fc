module wrc_equalizer_checker (
    input logic         clk,
    input logic         rst_n,
    input logic         tr_valid,
    input logic [  2:0] tr_count,
    input logic [ 39:0] tr_data,
    input logic [  4:0] tr_erase,
    input logic [ 21:0] tr_sb,
    input logic         eq_valid,
    input logic [  2:0] eq_count,
    input logic [ 39:0] eq_data,
    input logic [  4:0] eq_dec,
    input logic [ 21:0] eq_sb,
    // only the bits above the target are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ 35:0] eq_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         te_valid,
    input logic         dd_valid,
    input logic [767:0] zone_taps,
    input logic [ 31:0] zone_g1,
    input logic [ 31:0] zone_g2,
    input logic         cfg_eq_adapt_taps,
    input logic         cfg_eq_adapt_target,
    input logic         cfg_eq_freeze,
    // only the held taps are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [191:0] work_taps,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic         wb_valid,
    input logic [  2:0] wb_seq,
    input logic [  7:0] wb_g1,
    input logic [  7:0] wb_g2,
    input logic         evt_saturation
);

  localparam int LATENCY = 6;
  localparam int HISTORY = 15;
  localparam int LANES = 5;
  localparam int TAPS = 16;
  localparam logic [3:0] SETTLED = 4'd10;

  logic       [  3:0] settled_reg;

  // committed target sum of each sector in flight, by SEQ
  logic signed [ 8:0] target_sum_reg    [8];
  logic               tr_open_reg;

  // reference filter state
  logic signed [ 7:0] history_reg       [HISTORY];
  logic               history_erase_reg [HISTORY];
  logic        [191:0] committed_reg;
  logic               fixed_reg;
  logic               frozen_reg;

  logic signed [ 7:0] line              [HISTORY+LANES];
  logic               line_erase        [HISTORY+LANES];
  logic        [191:0] taps_now;
  logic               static_now;
  logic        [ 39:0] expected_now;
  logic        [  1:0] zone;

  assign zone = tr_sb[13:12];

  // the word is filtered with the set of the next cycle, so a commit in this
  // cycle already counts
  always_comb begin
    for (int i = 0; i < HISTORY; i++) begin
      line[i] = history_reg[i];
      line_erase[i] = history_erase_reg[i];
    end
    for (int i = 0; i < LANES; i++) begin
      line[HISTORY+i] = tr_erase[i] ? 8'sd0 : $signed(tr_data[8*i+:8]);
      line_erase[HISTORY+i] = tr_erase[i];
    end
    if (tr_sb[0]) begin
      taps_now = zone_taps[192*int'(zone)+:192];
      static_now = 1'b1;
    end else begin
      taps_now = committed_reg;
      static_now = fixed_reg || (frozen_reg && cfg_eq_freeze);
    end
    for (int i = 0; i < LANES; i++) begin
      int acc;
      int y;
      acc = 0;
      for (int j = 0; j < TAPS; j++) begin
        acc += int'($signed(taps_now[12*j+:12])) * int'(line[HISTORY+i-j]);
      end
      y = (acc + 512) >>> 10;
      if (y > 127) y = 127;
      if (y < -127) y = -127;
      if (line_erase[7+i]) y = -128;
      if (i >= int'(tr_count)) y = 0;
      expected_now[8*i+:8] = 8'(unsigned'(y));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_reg   <= '0;
      tr_open_reg   <= 1'b0;
      committed_reg <= '0;
      fixed_reg     <= 1'b1;
      frozen_reg    <= 1'b1;
      for (int i = 0; i < 8; i++) target_sum_reg[i] <= '0;
      for (int i = 0; i < HISTORY; i++) begin
        history_reg[i]       <= '0;
        history_erase_reg[i] <= 1'b1;
      end
    end else begin
      if (settled_reg != SETTLED) settled_reg <= settled_reg + 1'b1;
      if (tr_valid && tr_sb[0]) tr_open_reg <= 1'b1;
      else if (tr_valid && tr_sb[1]) tr_open_reg <= 1'b0;
      if (tr_valid) begin
        for (int i = 0; i < HISTORY; i++) begin
          history_reg[i]       <= line[i+int'(tr_count)];
          history_erase_reg[i] <= line_erase[i+int'(tr_count)];
        end
      end
      if (tr_valid && tr_sb[0]) begin
        target_sum_reg[tr_sb[11:9]] <= 9'($signed(zone_g1[8*int'(zone)+:8])) +
            9'($signed(zone_g2[8*int'(zone)+:8]));
        committed_reg <= taps_now;
        fixed_reg     <= !(cfg_eq_adapt_taps || cfg_eq_adapt_target);
        frozen_reg    <= 1'b1;
      end else begin
        frozen_reg <= frozen_reg && cfg_eq_freeze;
      end
    end
  end

  // expected words, delayed to the output
  logic [39:0] expected_reg[LATENCY];
  logic        check_reg   [LATENCY];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < LATENCY; i++) check_reg[i] <= 1'b0;
    end else begin
      expected_reg[0] <= expected_now;
      check_reg[0]    <= tr_valid && static_now;
      for (int i = 1; i < LATENCY; i++) begin
        expected_reg[i] <= expected_reg[i-1];
        check_reg[i]    <= check_reg[i-1];
      end
    end
  end

  // input stream contract
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> tr_count >= 3'd3 && tr_count <= 3'd5)
  else $error("wrc_equalizer: tr_count %0d", tr_count);

  a_sos_closed :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid && tr_sb[0] |-> !tr_open_reg)
  else $error("wrc_equalizer: SOS before the previous sector's EOS");

  // one eq word for every tr word, six cycles later, with its count and sideband
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg == SETTLED |-> eq_valid == $past(
      tr_valid, LATENCY
  ))
  else $error("wrc_equalizer: eq word not %0d cycles after its tr word", LATENCY);

  a_count_follows :
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg == SETTLED && eq_valid |->
                   eq_count == $past(tr_count, LATENCY))
  else $error("wrc_equalizer: count changed on its way through");

  a_sideband_follows :
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg == SETTLED && eq_valid |->
                   eq_sb == ($past(tr_sb, LATENCY) & 22'h3ffe03))
  else $error("wrc_equalizer: sideband changed on its way through");

  a_records_follow :
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg == SETTLED |->
                   te_valid == $past(eq_valid, 2) && dd_valid == $past(eq_valid, 2))
  else $error("wrc_equalizer: error records not two cycles after their word");

  a_desc_upper_zero :
  assert property (@(posedge clk) disable iff (!rst_n) eq_valid |-> eq_desc[35:16] == '0)
  else $error("wrc_equalizer: eq_desc carries bits above the target");

  a_saturation_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) evt_saturation |-> eq_valid)
  else $error("wrc_equalizer: saturation event without a word");

  // with adaptation off or frozen the output is the static filter of the committed taps
  a_static_filter :
  assert property (@(posedge clk) disable iff (!rst_n) settled_reg == SETTLED && eq_valid &&
                   check_reg[LATENCY-1] |-> eq_data == expected_reg[LATENCY-1])
  else $error("wrc_equalizer: output %h differs from the static filter %h", eq_data,
              expected_reg[LATENCY-1]);

  // the cursor and its two neighbours never adapt
  a_held_taps :
  assert property (@(posedge clk) disable iff (!rst_n)
      work_taps[12*7+:36] == committed_reg[12*7+:36])
  else $error("wrc_equalizer: tap 7, 8 or 9 moved away from its committed code");

  // a record keeps the committed target sum unless g2 was clamped
  a_record_target_sum :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_g2 != 8'h7f && wb_g2 != 8'h80 |->
                   9'($signed(wb_g1)) + 9'($signed(wb_g2)) == target_sum_reg[wb_seq])
  else $error("wrc_equalizer: record target %0d + %0d leaves the committed sum %0d", $signed(wb_g1),
              $signed(wb_g2), target_sum_reg[wb_seq]);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_erased_decides_zero :
    assert property (@(posedge clk) disable iff (!rst_n) eq_valid && eq_data[8*lane+:8] == 8'h80 |->
                     !eq_dec[lane])
    else $error("wrc_equalizer: erased lane %0d with a decision", lane);

    a_empty_lane_zero :
    assert property (@(posedge clk) disable iff (!rst_n) eq_valid && lane >= eq_count |->
                     eq_data[8*lane+:8] == '0 && !eq_dec[lane])
    else $error("wrc_equalizer: lane %0d above the count is not zero", lane);
  end

endmodule

bind wrc_equalizer wrc_equalizer_checker u_equalizer_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .tr_valid           (tr_valid),
    .tr_count           (tr_count),
    .tr_data            (tr_data),
    .tr_erase           (tr_erase),
    .tr_sb              (tr_sb),
    .eq_valid           (eq_valid),
    .eq_count           (eq_count),
    .eq_data            (eq_data),
    .eq_dec             (eq_dec),
    .eq_sb              (eq_sb),
    .eq_desc            (eq_desc),
    .te_valid           (te_valid),
    .dd_valid           (dd_valid),
    .zone_taps          (zone_taps),
    .zone_g1            (zone_g1),
    .zone_g2            (zone_g2),
    .cfg_eq_adapt_taps  (cfg_eq_adapt_taps),
    .cfg_eq_adapt_target(cfg_eq_adapt_target),
    .cfg_eq_freeze      (cfg_eq_freeze),
    .work_taps          (work_taps),
    .wb_valid           (wb_valid),
    .wb_seq             (wb_seq),
    .wb_g1              (wb_g1),
    .wb_g2              (wb_g2),
    .evt_saturation     (evt_saturation)
);
