module tb_targets;

  import "DPI-C" function int tgt_init(
    input int  seed,
    input real snr_db,
    input real jitter_share,
    input real offset,
    input real phase,
    input int  sector_count,
    input int  length,
    input int  gap_bits,
    input int  verbosity,
    input real design_snr,
    input int  strict_overflow,
    input int  end_to_end,
    input string drops
  );
  import "DPI-C" function int tgt_noise(
    input int  wb,
    input int  ta,
    input int  skip,
    input real amplitude,
    input real decay
  );
  import "DPI-C" function int tgt_set(
    input string key,
    input real   value
  );
  import "DPI-C" function int tgt_config(
    input  int index,
    output int addr,
    output int data
  );
  import "DPI-C" function int tgt_taps_match(
    input bit [767:0] zone_taps,
    input bit [ 31:0] zone_g1
  );
  import "DPI-C" function void tgt_cycle(
    input  int vga,
    input  int offset,
    output int read_gate,
    output int tag,
    output int zone,
    output int adc_data
  );
  import "DPI-C" function void tgt_tr(
    input bit [2:0] count,
    input bit [14:0] index,
    input bit [39:0] mu,
    input int sb,
    input int learned
  );
  import "DPI-C" function void tgt_fr(
    input longint cycle,
    input int data,
    input int sb,
    input bit [35:0] desc,
    input bit [319:0] p1,
    input bit [319:0] p2,
    input bit [223:0] var_code
  );
  import "DPI-C" function void tgt_present(
    input longint cycle,
    input int tuser
  );
  import "DPI-C" function void tgt_beat(
    input longint cycle,
    input int tdata,
    input int tkeep,
    input int tlast,
    input int tuser
  );
  import "DPI-C" function void tgt_event(
    input int drop,
    input int drop_tag
  );
  import "DPI-C" function void tgt_result(input int code);
  import "DPI-C" function int tgt_packets_closed();
  import "DPI-C" function int tgt_check_status(
    input int irq_raw,
    input int drop_reg,
    input int irq
  );
  import "DPI-C" function void tgt_zone_word(
    input longint cycle,
    input int addr,
    input int data
  );
  import "DPI-C" function void tgt_zone_sample(input int sector);
  import "DPI-C" function int tgt_report(
    input real latency_limit,
    input int  expect_all,
    input real ber_max,
    input int  expect_overflow,
    input int  expect_missed
  );

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        adc_valid = 1'b0;
  logic [23:0] adc_data = '0;
  logic        read_gate = 1'b0;
  logic [ 7:0] sector_tag = '0;
  logic [ 1:0] sector_zone = '0;
  wire  [ 6:0] afe_vga_code;
  wire  [ 6:0] afe_offset_code;

  wire         llr_tvalid;
  logic        llr_tready = 1'b0;
  wire  [31:0] llr_tdata;
  wire  [ 3:0] llr_tkeep;
  wire         llr_tlast;
  wire  [15:0] llr_tuser;
  wire         rllr_tvalid;
  wire  [31:0] rllr_tdata;
  wire  [ 3:0] rllr_tkeep;
  wire         rllr_tlast;
  wire  [15:0] rllr_tuser;
  wire         ext_tready;

  logic [11:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  wire         pready;
  wire  [31:0] prdata;
  wire         pslverr;
  wire         irq;

  wrc_top dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .adc_valid         (adc_valid),
      .adc_data          (adc_data),
      .read_gate         (read_gate),
      .sector_tag        (sector_tag),
      .sector_zone       (sector_zone),
      .afe_vga_code      (afe_vga_code),
      .afe_offset_code   (afe_offset_code),
      .m_axis_llr_tvalid (llr_tvalid),
      .m_axis_llr_tready (llr_tready),
      .m_axis_llr_tdata  (llr_tdata),
      .m_axis_llr_tkeep  (llr_tkeep),
      .m_axis_llr_tlast  (llr_tlast),
      .m_axis_llr_tuser  (llr_tuser),
      .m_axis_rllr_tvalid(rllr_tvalid),
      .m_axis_rllr_tready(1'b1),
      .m_axis_rllr_tdata (rllr_tdata),
      .m_axis_rllr_tkeep (rllr_tkeep),
      .m_axis_rllr_tlast (rllr_tlast),
      .m_axis_rllr_tuser (rllr_tuser),
      .s_axis_ext_tvalid (1'b0),
      .s_axis_ext_tready (ext_tready),
      .s_axis_ext_tdata  (32'd0),
      .s_axis_ext_tkeep  (4'd0),
      .s_axis_ext_tlast  (1'b0),
      .s_axis_ext_tuser  (16'd0),
      .s_apb_paddr       (paddr),
      .s_apb_psel        (psel),
      .s_apb_penable     (penable),
      .s_apb_pwrite      (pwrite),
      .s_apb_pwdata      (pwdata),
      .s_apb_pstrb       (4'hf),
      .s_apb_pprot       (3'd0),
      .s_apb_pready      (pready),
      .s_apb_prdata      (prdata),
      .s_apb_pslverr     (pslverr),
      .irq               (irq)
  );

  wrc_llr_axis_checker #(
      .REPLAY(1'b0)
  ) llr_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(llr_tvalid),
      .tready(llr_tready),
      .tdata (llr_tdata),
      .tkeep (llr_tkeep),
      .tlast (llr_tlast),
      .tuser (llr_tuser),
      .codeword_bits(dut.cfg_codeword_length)
  );

  always #1 clk = ~clk;

  int     seed = 1;
  real    snr_db = 24.0;
  real    design_snr = 18.0;
  real    jitter_share = 0.5;
  real    offset = 0.0;
  real    phase = 0.0;
  int     sector_count = 3;
  int     length = 4096;
  int     gap_bits = 64;
  int     verbosity = 1;
  real    latency_limit = 700.0;
  int     ready_percent = 100;
  int     stall_start = -1;
  int     stall_length = 0;
  int     strict = 1;
  int     expect_all = 1;
  real    ber_max = 0.0;
  int     expect_overflow = 0;
  int     end_to_end = 0;
  string  drops = "";
  int     expect_missed = -1;
  int     noise_wb = 0;
  int     noise_ta = 0;
  int     noise_skip = 0;
  real    asperity = 0.0;
  real    asperity_decay = 150.0;
  longint timeout_cycles = 0;
  longint cycle_count = 0;
  bit     shown = 1'b0;
  string  option_names[] = '{
      "wb",
      "adapt",
      "detune",
      "ber_from",
      "max_slips",
      "fit",
      "delay_bound",
      "phase_bound",
      "watch_taps",
      "sector_phase"
  };
  int     watch_taps = 0;
  bit     apb_busy = 1'b0;
  bit     watching = 1'b0;
  bit     running = 1'b0;

  // adc and sector control
  always @(posedge clk) begin
    int gate;
    int tag;
    int zone;
    int data;
    cycle_count <= cycle_count + 1;
    if (rst_n && running) begin
      tgt_cycle(int'(afe_vga_code), int'(afe_offset_code), gate, tag, zone, data);
      adc_valid   <= 1'b1;
      adc_data    <= data[23:0];
      read_gate   <= gate[0];
      sector_tag  <= tag[7:0];
      sector_zone <= zone[1:0];
    end
  end

  // zone 0 learned flag as the timing unit latched it, four cycles before a tr_ word leaves
  logic [7:0] learned_history = '0;
  always @(posedge clk) learned_history <= {learned_history[6:0], dut.zone_freq_learned[0]};

  // internal streams: interpolation instants and the detector input
  always @(posedge clk) begin
    if (rst_n && running) begin
      if (dut.tr_valid)
        tgt_tr(dut.tr_count, dut.tr_index, dut.tr_mu, int'(dut.tr_sb), int'(learned_history[3]));
      if (dut.fr_valid)
        tgt_fr(cycle_count, int'(dut.fr_data), int'(dut.fr_sb), dut.fr_desc, dut.zone_np_p1,
               dut.zone_np_p2, dut.zone_np_var);
      if (dut.evt_llr_drop) tgt_event(1, int'(dut.evt_llr_drop_tag));
      if (dut.res_valid) tgt_result(int'(dut.res_code));
    end
  end

  // llr sink
  always @(posedge clk) begin
    bit stalled;
    if (rst_n && running) begin
      if (llr_tvalid && !shown) tgt_present(cycle_count, int'(llr_tuser));
      shown <= llr_tvalid && !llr_tready;
      if (llr_tvalid && llr_tready)
        tgt_beat(cycle_count, int'(llr_tdata), int'(llr_tkeep), int'(llr_tlast), int'(llr_tuser));
    end
    stalled = stall_start >= 0 && cycle_count + 1 >= stall_start &&
        cycle_count + 1 < stall_start + stall_length;
    llr_tready <= !stalled && ($urandom % 100) < ready_percent;
  end

  // watchdog for a port that never answers
  always @(posedge clk) begin
    if (timeout_cycles > 0 && cycle_count > timeout_cycles + 20000) begin
      $display("det top: FAIL, watchdog at cycle %0d (running %0d, psel %0d, pready %0d)",
               cycle_count, running, psel, pready);
      $finish;
    end
  end

  task automatic apb_write(input int addr, input int data);
    paddr   <= addr[11:0];
    pwdata  <= data;
    pwrite  <= 1'b1;
    psel    <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    if (pslverr) $display("det top: apb write to %03x answered with an error", addr);
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    @(posedge clk);
  endtask

  task automatic apb_read(input int addr, output int data);
    paddr   <= addr[11:0];
    pwrite  <= 1'b0;
    psel    <= 1'b1;
    penable <= 1'b0;
    @(posedge clk);
    penable <= 1'b1;
    @(posedge clk);
    while (!pready) @(posedge clk);
    data = prdata;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // zone 0 live taps and target over apb after every sector that closes
  initial begin
    int closed;
    int data;
    wait (running);
    closed = 0;
    watching = watch_taps != 0;
    while (watching) begin
      @(posedge clk);
      if (tgt_packets_closed() > closed && watching) begin
        closed = tgt_packets_closed();
        apb_busy = 1'b1;
        for (int j = 0; j < 16; j++) begin
          apb_read('h840 + 4 * j, data);
          tgt_zone_word(cycle_count, 'h840 + 4 * j, data);
        end
        apb_read('h880, data);
        tgt_zone_word(cycle_count, 'h880, data);
        tgt_zone_sample(closed);
        apb_busy = 1'b0;
      end
    end
  end

  initial begin
    int failures;
    int addr;
    int data;
    int index;
    int irq_raw;
    int drop_reg;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("snr=%f", snr_db));
    void'($value$plusargs("design_snr=%f", design_snr));
    void'($value$plusargs("jitter=%f", jitter_share));
    void'($value$plusargs("offset=%f", offset));
    void'($value$plusargs("phase=%f", phase));
    void'($value$plusargs("sectors=%d", sector_count));
    void'($value$plusargs("length=%d", length));
    void'($value$plusargs("gap=%d", gap_bits));
    void'($value$plusargs("verbose=%d", verbosity));
    void'($value$plusargs("latency=%f", latency_limit));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("stall_start=%d", stall_start));
    void'($value$plusargs("stall_length=%d", stall_length));
    void'($value$plusargs("strict=%d", strict));
    void'($value$plusargs("expect_all=%d", expect_all));
    void'($value$plusargs("ber_max=%f", ber_max));
    void'($value$plusargs("expect_overflow=%d", expect_overflow));
    void'($value$plusargs("e2e=%d", end_to_end));
    void'($value$plusargs("drops=%s", drops));
    void'($value$plusargs("expect_missed=%d", expect_missed));
    void'($value$plusargs("ns_wb=%d", noise_wb));
    void'($value$plusargs("ta=%d", noise_ta));
    void'($value$plusargs("skip=%d", noise_skip));
    void'($value$plusargs("asperity=%f", asperity));
    void'($value$plusargs("asperity_decay=%f", asperity_decay));
    void'($value$plusargs("watch_taps=%d", watch_taps));
    void'($urandom(seed));
    foreach (option_names[i]) begin
      real value;
      if ($value$plusargs({option_names[i], "=%f"}, value)) begin
        if (tgt_set(option_names[i], value) != 0) $fatal(1, "option %s refused", option_names[i]);
      end
    end
    if (tgt_init(
            seed,
            snr_db,
            jitter_share,
            offset,
            phase,
            sector_count,
            length,
            gap_bits,
            verbosity,
            design_snr,
            strict,
            end_to_end,
            drops
        ) != 0) begin
      $display("det top: FAIL, the channel or tap design refused the configuration");
      $finish;
    end
    if (tgt_noise(noise_wb, noise_ta, noise_skip, asperity, asperity_decay) != 0) begin
      $display("det top: FAIL, the channel refused the asperities");
      $finish;
    end
    timeout_cycles = 4000 + longint'(sector_count) * (longint'(length) + 800) / 3;

    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    index = 0;
    while (tgt_config(
        index, addr, data
    ) != 0) begin
      apb_write(addr, data);
      index++;
    end
    running <= 1'b1;

    while (tgt_packets_closed() < sector_count && cycle_count < timeout_cycles) @(posedge clk);
    repeat (64) @(posedge clk);
    watching = 1'b0;
    while (apb_busy) @(posedge clk);
    if (tgt_taps_match(dut.zone_taps, dut.zone_g1) == 0)
      $display("det top: the programmed taps and target are not on the zone 0 bus");
    else if ($test$plusargs("wb") || $test$plusargs("detune"))
      $display("det top: zone 0 taps not compared, because write-back or a detuned start changes them");
    if (cycle_count >= timeout_cycles)
      $display(
          "det top: timeout after %0d cycles with %0d of %0d packets",
          cycle_count,
          tgt_packets_closed(),
          sector_count
      );
    apb_read('h100, irq_raw);
    apb_read('h110, drop_reg);
    void'(tgt_check_status(irq_raw, drop_reg, int'(irq)));
    failures = tgt_report(latency_limit, expect_all, ber_max, expect_overflow, expect_missed);
    if (cycle_count >= timeout_cycles) failures++;
    if (tgt_taps_match(dut.zone_taps, dut.zone_g1) == 0) failures++;
    failures += llr_checker.violations;
    $display("det top: %0d stream protocol violations", llr_checker.violations);
    if (failures == 0) $display("det top: PASS");
    else $display("det top: FAIL (%0d failures)", failures);
    $finish;
  end

endmodule
