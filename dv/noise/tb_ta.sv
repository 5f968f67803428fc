// thermal-asperity detection of wrc_frontend against a reference written from the front-end chapter
module tb_ta;

  localparam int CYCLES = 24000;
  localparam int LATENCY = 13;

  logic clk = 0;
  logic rst_n = 0;
  int cycle = 0;

  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  logic         adc_valid = 0;
  logic [ 23:0] adc_data = '0;
  logic         read_gate = 0;
  logic         cfg_ta_en = 0;
  logic [  8:0] cfg_ta_threshold = 9'd320;
  logic [  9:0] cfg_ta_hangover = 10'd64;

  wire  [  6:0] afe_vga_code;
  wire  [  6:0] afe_offset_code;
  wire          fe_valid;
  wire  [ 31:0] fe_data;
  wire  [  3:0] fe_erase;
  wire  [ 21:0] fe_sb;
  wire          sos_pulse;
  wire  [  1:0] sos_zone;
  wire  [  2:0] sos_seq;
  wire          wb_valid;
  wire  [  2:0] wb_seq;
  wire  [  6:0] wb_vga;
  wire  [  6:0] wb_offset;
  wire  [ 15:0] wb_dc_fine;
  wire          evt_adc_gap;
  wire          evt_ta;

  wrc_frontend dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .adc_valid         (adc_valid),
      .adc_data          (adc_data),
      .read_gate         (read_gate),
      .sector_tag        (8'd5),
      .sector_zone       (2'd1),
      .afe_vga_code      (afe_vga_code),
      .afe_offset_code   (afe_offset_code),
      .fe_valid          (fe_valid),
      .fe_data           (fe_data),
      .fe_erase          (fe_erase),
      .fe_sb             (fe_sb),
      .dd_valid          (1'b0),
      .dd_seq            (3'd0),
      .dd_dc_error       (13'd0),
      .dd_agc_error      (13'd0),
      .cfg_dc_freeze     (1'b0),
      .cfg_agc_freeze    (1'b0),
      .cfg_pre_words     (8'd255),
      .cfg_ta_en         (cfg_ta_en),
      .cfg_ta_threshold  (cfg_ta_threshold),
      .cfg_ta_hangover   (cfg_ta_hangover),
      .zone_vga_init     ({4{7'd64}}),
      .zone_offset_init  (28'd0),
      .zone_dc_fine      (64'd0),
      .zone_asym         (32'd0),
      .zone_agc_ref      ({4{16'd16384}}),
      .zone_dc_pre_shift ({4{5'd6}}),
      .zone_dc_dd_shift  ({4{5'd9}}),
      .zone_agc_pre_shift({4{5'd14}}),
      .zone_agc_dd_shift ({4{5'd10}}),
      .sos_pulse         (sos_pulse),
      .sos_zone          (sos_zone),
      .sos_seq           (sos_seq),
      .wb_valid          (wb_valid),
      .wb_seq            (wb_seq),
      .wb_vga            (wb_vga),
      .wb_offset         (wb_offset),
      .wb_dc_fine        (wb_dc_fine),
      .evt_adc_gap       (evt_adc_gap),
      .evt_ta            (evt_ta)
  );

  // stimulus and settings of every cycle, by the cycle in which they are on the inputs
  int word_sum[CYCLES];
  bit word_valid[CYCLES];
  bit word_live[CYCLES];
  bit ta_en_at[CYCLES];
  int threshold_at[CYCLES];
  int hangover_at[CYCLES];
  int expected_count[CYCLES];
  bit expected_active[CYCLES];

  int errors = 0;
  int checks = 0;
  int erased_words = 0;
  int asperities = 0;
  int held_cycles = 0;
  int stepped_cycles = 0;
  int seed = 1;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // reference, in word order
  function automatic void build_reference(int last);
    int count = 0;
    for (int c = 0; c < last; c++) begin
      expected_count[c] = 0;
      expected_active[c] = 0;
    end
    for (int c = 4; c + 4 < last; c++) begin
      int baseline = 0;
      bit detect;
      for (int j = 0; j < 4; j++) baseline += word_live[c-j] ? word_sum[c-j] : 0;
      detect = ta_en_at[c+3] && (baseline > threshold_at[c+3] || baseline < -threshold_at[c+3]);
      detect = detect && word_live[c+1] && word_live[c+2] && word_live[c+3];
      // K(c - 4) is formed in cycle c + 4
      if (!word_live[c+4]) count = 0;
      else if (detect) count = hangover_at[c+4] + 5;
      else if (count > 0) count--;
      expected_count[c-4] = count;
      expected_active[c-4] = count > 0;
    end
  endfunction

  // asperity shape: a fast rise and a slow decay, in ADC codes
  real bump[CYCLES];

  task automatic place_asperity(int start, real amplitude, int rise_words, int decay_words);
    for (int c = start; c < CYCLES && c < start + 20 * decay_words; c++) begin
      real age = c - start;
      real shape = $exp(-age / decay_words) * (1.0 - $exp(-(age + 1.0) / rise_words));
      bump[c] += amplitude * shape;
    end
    asperities++;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    foreach (bump[c]) bump[c] = 0.0;
    place_asperity(150, 14.0, 1, 40);
    place_asperity(2000, 14.0, 1, 150);
    place_asperity(5150, 12.0, 2, 30);
    place_asperity(15120, -15.0, 1, 50);
    place_asperity(20200, 18.0, 1, 40);
    place_asperity(6000, -12.0, 2, 60);
    place_asperity(9000, 20.0, 1, 400);
    place_asperity(9300, 10.0, 1, 100);
    place_asperity(14000, 9.0, 3, 300);
    place_asperity(18500, 16.0, 1, 200);
  end

  // drive one word a cycle at the falling edge; the cycle number is the one that samples it
  initial begin
    int release_cycle = 6;
    @(negedge clk);
    while (cycle < CYCLES - 40) begin
      int c;
      int sum;
      c = cycle;
      sum = 0;
      rst_n = (c >= release_cycle);
      if (c == 11000) release_cycle = c + 5;
      if (c == 11000) rst_n = 0;
      read_gate = (c % 5000) > 40 && (c % 5000) < 4700;
      adc_valid = !((c % 3000) > 1500 && (c % 3000) < 1504);
      if (c % 2500 == 100) begin
        cfg_ta_en = (c / 2500) % 4 != 3;
        cfg_ta_threshold = 9'($urandom_range(60, 140));
        cfg_ta_hangover = 10'($urandom_range(0, 90));
      end
      for (int i = 0; i < 4; i++) begin
        int data;
        data = ((4 * c + i) % 4 < 2 ? 14 : -14) + $urandom_range(0, 6) - 3 + int'(bump[c]);
        if ($urandom_range(0, 40) == 0) data = $urandom_range(0, 63) - 32;
        data = data > 31 ? 31 : (data < -32 ? -32 : data);
        adc_data[6*i+:6] = 6'(data);
        sum += data;
      end
      word_sum[c] = adc_valid ? sum : 0;
      word_valid[c] = adc_valid;
      word_live[c] = rst_n;
      ta_en_at[c] = cfg_ta_en;
      threshold_at[c] = cfg_ta_threshold;
      hangover_at[c] = cfg_ta_hangover;
      @(negedge clk);
    end
  end

  // outputs: the word of cycle c leaves in cycle c + 13 and is in S9 in cycle c + 9
  initial begin
    wait (cycle == CYCLES - 30);
    build_reference(CYCLES - 30);
    $display("reference built");
  end

  int count_seen[CYCLES];
  bit erase_seen[CYCLES];
  bit fe_valid_seen[CYCLES];
  bit event_seen[CYCLES];
  bit hold_seen[CYCLES];
  bit step_seen[CYCLES];

  always @(negedge clk) begin
    if (cycle < CYCLES) begin
      count_seen[cycle] = int'(dut.u_ta.count_reg);
      erase_seen[cycle] = fe_erase != 4'h0;
      fe_valid_seen[cycle] = fe_valid;
      event_seen[cycle] = evt_ta;
      hold_seen[cycle] = dut.u_loop.hold;
      step_seen[cycle] = dut.u_loop.dc_step || dut.u_loop.agc_step;
    end
  end

  initial begin
    wait (cycle == CYCLES - 20);
    for (int j = 20; j + LATENCY < CYCLES - 40; j++) begin
      bit live;
      live = word_live[j] && word_live[j-4] && j >= 16 && !(j > 11000 - 20 && j < 11000 + 30);
      if (!live) continue;
      checks++;
      if ((count_seen[j+9] > 0) != expected_active[j])
        fail($sformatf("word %0d: asperity %0d, expected %0d (count %0d)", j,
                       count_seen[j+9] > 0, expected_active[j], expected_count[j]));
      if (fe_valid_seen[j+LATENCY]) begin
        bit expected_erase;
        expected_erase = expected_active[j] || !word_valid[j];
        checks++;
        if (erase_seen[j+LATENCY] != expected_erase)
          fail($sformatf("word %0d: erase %0d, expected %0d", j, erase_seen[j+LATENCY],
                         expected_erase));
        if (expected_active[j]) erased_words++;
      end
      checks++;
      if (event_seen[j+9] != (expected_active[j] && !expected_active[j-1]))
        fail($sformatf("word %0d: evt_ta %0d", j, event_seen[j+9]));
      checks++;
      if (hold_seen[j+9] != expected_active[j]) fail($sformatf("word %0d: loop hold differs", j));
      if (expected_active[j] && step_seen[j+9]) fail($sformatf("word %0d: loop stepped in a hold", j));
      if (expected_active[j]) held_cycles++;
      else if (step_seen[j+9]) stepped_cycles++;
    end
    if (errors == 0 && erased_words > 500 && held_cycles > 500 && stepped_cycles > 300)
      $display("PASS tb_ta: %0d checks, %0d erased words, %0d held and %0d stepping cycles",
               checks, erased_words, held_cycles, stepped_cycles);
    else
      $display("FAIL tb_ta: %0d errors in %0d checks, %0d erased words, %0d held, %0d stepping",
               errors, checks, erased_words, held_cycles, stepped_cycles);
    $finish;
  end

endmodule
