module tb_bank;

  import "DPI-C" function int bank_tb_init(
    input int seed,
    input int count,
    input int mode,
    input int strict,
    input int zone_period,
    input int corners
  );
  import "DPI-C" function int bank_tb_drive(
    input longint cycle,
    output bit valid,
    output bit [31:0] data,
    output bit [21:0] sb,
    output bit [35:0] desc,
    output bit [319:0] p1,
    output bit [319:0] p2,
    output bit [223:0] var_code
  );
  import "DPI-C" function void bank_tb_beat(
    input longint cycle,
    input int tdata,
    input int tkeep,
    input int tlast,
    input int tuser
  );
  import "DPI-C" function void bank_tb_present(input longint cycle);
  import "DPI-C" function void bank_tb_ns(
    input longint cycle,
    input bit [3:0] dec,
    input bit [3:0] keep,
    input bit first,
    input bit last,
    input bit [7:0] tag
  );
  import "DPI-C" function void bank_tb_event(
    input longint cycle,
    input bit overflow,
    input bit drop,
    input bit [7:0] drop_tag,
    input bit pool
  );
  import "DPI-C" function int bank_tb_done();
  import "DPI-C" function int bank_tb_report(input int latency_limit);

  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         fr_valid = 1'b0;
  logic [ 31:0] fr_data = '0;
  logic [ 21:0] fr_sb = '0;
  logic [ 35:0] fr_desc = '0;
  logic [319:0] zone_np_p1 = '0;
  logic [319:0] zone_np_p2 = '0;
  logic [223:0] zone_np_var = '0;
  wire          tvalid;
  logic         tready = 1'b0;
  wire  [ 31:0] tdata;
  wire  [  3:0] tkeep;
  wire          tlast;
  wire  [ 15:0] tuser;
  wire          rllr_tvalid;
  wire  [ 31:0] rllr_tdata;
  wire  [  3:0] rllr_tkeep;
  wire          rllr_tlast;
  wire  [ 15:0] rllr_tuser;
  int           replay_beats = 0;
  wire          ns_valid;
  wire  [  3:0] ns_dec;
  wire  [  3:0] ns_keep;
  wire          ns_first;
  wire          ns_last;
  wire  [  7:0] ns_tag;
  wire          evt_llr_overflow;
  wire          evt_llr_drop;
  wire  [  7:0] evt_llr_drop_tag;
  wire          evt_pool_exhausted;
  wire  [  7:0] evt_pool_tag;

  wrc_detector_bank bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .fr_valid          (fr_valid),
      .fr_data           (fr_data),
      .fr_sb             (fr_sb),
      .fr_desc           (fr_desc),
      .sector_take       (6'd0),
      .zone_np_p1        (zone_np_p1),
      .zone_np_p2        (zone_np_p2),
      .zone_np_var       (zone_np_var),
      .m_axis_llr_tvalid (tvalid),
      .m_axis_llr_tready (tready),
      .m_axis_llr_tdata  (tdata),
      .m_axis_llr_tkeep  (tkeep),
      .m_axis_llr_tlast  (tlast),
      .m_axis_llr_tuser  (tuser),
      .m_axis_rllr_tvalid(rllr_tvalid),
      .m_axis_rllr_tready(1'b1),
      .m_axis_rllr_tdata (rllr_tdata),
      .m_axis_rllr_tkeep (rllr_tkeep),
      .m_axis_rllr_tlast (rllr_tlast),
      .m_axis_rllr_tuser (rllr_tuser),
      .ns_valid          (ns_valid),
      .ns_dec            (ns_dec),
      .ns_keep           (ns_keep),
      .ns_first          (ns_first),
      .ns_last           (ns_last),
      .ns_tag            (ns_tag),
      .snap_valid        (),
      .snap_ok           (),
      .snap_set          (),
      .pin_valid         (1'b0),
      .pin_set           (4'd0),
      .unpin_mask        (16'd0),
      .slot_length       (48'd0),
      .slot_set          (12'd0),
      .slot_start        (12'd0),
      .sb_rd_valid       (),
      .sb_rd_slot        (),
      .sb_rd_word        (),
      .sb_rd_ready       (2'b00),
      .sb_rd_data_valid  (2'b00),
      .sb_rd_data        (256'd0),
      .replay_start      (1'b0),
      .replay_slot       (2'd0),
      .replay_tag        (8'd0),
      .replay_end        (),
      .prior_entries     (11'd0),
      .prior_full        (1'b0),
      .prior_done        (1'b0),
      .prior_length_error(1'b0),
      .ring_base         (),
      .ring_rd_en        (),
      .ring_rd_entry     (),
      .ring_rd_data      (192'd0),
      .evt_llr_overflow_take(),
      .evt_replay_done   (),
      .evt_llr_overflow  (evt_llr_overflow),
      .evt_llr_drop      (evt_llr_drop),
      .evt_llr_drop_tag  (evt_llr_drop_tag),
      .evt_pool_exhausted(evt_pool_exhausted),
      .evt_pool_tag      (evt_pool_tag)
  );

  wrc_llr_axis_checker #(
      .REPLAY(1'b0)
  ) llr_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(tvalid),
      .tready(tready),
      .tdata (tdata),
      .tkeep (tkeep),
      .tlast (tlast),
      .tuser (tuser),
      .codeword_bits(16'd0)
  );

  always #1 clk = ~clk;

  longint cycle = 0;
  bit     driving = 1'b0;
  bit     more = 1'b1;
  bit     shown = 1'b0;
  int     ready_percent = 100;
  int     stall_start = -1;
  int     stall_length = 0;
  int     latency_limit = 0;

  // fr_ stream and zone fields
  always @(posedge clk) begin
    bit v;
    bit [31:0] d;
    bit [21:0] s;
    bit [35:0] c;
    bit [319:0] p1;
    bit [319:0] p2;
    bit [223:0] vc;
    cycle <= cycle + 1;
    if (driving && more) begin
      more = bank_tb_drive(cycle + 1, v, d, s, c, p1, p2, vc) != 0;
      fr_valid    <= v;
      fr_data     <= d;
      fr_sb       <= s;
      fr_desc     <= c;
      zone_np_p1  <= p1;
      zone_np_p2  <= p2;
      zone_np_var <= vc;
    end else begin
      fr_valid <= 1'b0;
    end
  end

  // llr sink, decisions and events
  always @(posedge clk) begin
    bit stalled;
    if (rst_n) begin
      if (tvalid && !shown && latency_limit > 0) bank_tb_present(cycle);
      shown <= tvalid && !tready ? 1'b1 : 1'b0;
      if (tvalid && tready) bank_tb_beat(cycle, int'(tdata), int'(tkeep), int'(tlast), int'(tuser));
      if (ns_valid) bank_tb_ns(cycle, ns_dec, ns_keep, ns_first, ns_last, ns_tag);
      if (evt_llr_overflow || evt_llr_drop || evt_pool_exhausted)
        bank_tb_event(cycle, evt_llr_overflow, evt_llr_drop, evt_llr_drop_tag, evt_pool_exhausted);
    end
    // no replay window is dispatched without an extrinsic input
    if (rst_n && rllr_tvalid) replay_beats++;
    stalled = stall_start >= 0 && cycle + 1 >= stall_start && cycle + 1 < stall_start + stall_length;
    tready <= !stalled && ($urandom % 100) < ready_percent;
  end

  initial begin
    int seed = 1;
    int count = 30;
    int mode = 0;
    int strict = 1;
    int zone_period = 997;
    int corners = 0;
    int failures;
    longint limit;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sectors=%d", count));
    void'($value$plusargs("mode=%d", mode));
    void'($value$plusargs("strict=%d", strict));
    void'($value$plusargs("zone_period=%d", zone_period));
    void'($value$plusargs("corners=%d", corners));
    void'($value$plusargs("ready=%d", ready_percent));
    void'($value$plusargs("stall_start=%d", stall_start));
    void'($value$plusargs("stall_length=%d", stall_length));
    void'($value$plusargs("latency=%d", latency_limit));
    void'($urandom(seed));
    void'(bank_tb_init(seed, count, mode, strict, zone_period, corners));
    repeat (10) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    driving <= 1'b1;
    limit = 0;
    while (more) @(posedge clk);
    while (!bank_tb_done() && limit < 400000) begin
      @(posedge clk);
      limit++;
    end
    repeat (16) @(posedge clk);
    failures = bank_tb_report(latency_limit);
    failures += llr_checker.violations;
    if (replay_beats != 0) begin
      $display("bank tb: %0d cycles with the replay stream valid, none expected", replay_beats);
      failures++;
    end
    $display("bank tb: %0d stream protocol violations, %0d packets on the port",
             llr_checker.violations, llr_checker.packets);
    if (failures == 0) $display("bank tb: PASS");
    else $display("bank tb: FAIL (%0d failures)", failures);
    $finish;
  end

endmodule
