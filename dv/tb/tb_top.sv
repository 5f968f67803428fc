module tb_top;

  // channel and afe
  import "DPI-C" function void sp_channel_defaults();
  import "DPI-C" function int sp_channel_override(input string pairs);
  import "DPI-C" function int sp_case_load(input string path);
  import "DPI-C" function string sp_case_error();
  import "DPI-C" function int sp_adc_cycle(
    input  int vga_code,
    input  int offset_code,
    output int valid,
    output int gate,
    output int tag,
    output int zone
  );
  import "DPI-C" function int sp_sector_count();
  import "DPI-C" function int sp_sector_field(
    input int index,
    input string field
  );

  // stream comparison
  import "DPI-C" function int sp_top_begin(input int fir_check);
  import "DPI-C" function int sp_top_end(
    input int want_llr,
    input int first_sector,
    input int want_end_count,
    input int mark_margin
  );
  import "DPI-C" function void sp_top_cycle(
    input int rst_n,
    input int adc_valid,
    input int adc_data,
    input int read_gate,
    input int sector_tag,
    input int sector_zone,
    input int vga_code,
    input int offset_code,
    input int fe_valid,
    input int fe_data,
    input int fe_erase,
    input int fe_sb,
    input int fe_afe_step,
    input int tr_valid,
    input int tr_count,
    input longint tr_data,
    input int tr_erase,
    input int tr_track,
    input int tr_sb,
    input int eq_valid,
    input int eq_count,
    input longint eq_data,
    input int eq_dec,
    input int eq_sb,
    input longint eq_desc,
    input int te_valid,
    input int te_seq,
    input int te_error,
    input int te_count,
    input int dd_valid,
    input int dd_seq,
    input int dd_dc_error,
    input int dd_agc_error,
    input int al_valid,
    input int al_data,
    input int al_dec,
    input int al_sb,
    input longint al_desc,
    input int fr_valid,
    input int fr_data,
    input int fr_sb,
    input longint fr_desc,
    input int psel,
    input int penable,
    input int pwrite,
    input int paddr,
    input int pwdata,
    input int pstrb,
    input int pready,
    input int prdata,
    input int pslverr,
    input int irq
  );
  import "DPI-C" function void sp_top_instants(
    input int     rst_n,
    input int     tr_valid,
    input int     tr_count,
    input int     tr_index,
    input longint tr_mu,
    input int     tr_sb
  );
  import "DPI-C" function void sp_top_slip_limit(input int limit);
  import "DPI-C" function void sp_top_first_read_limit(input real limit);
  import "DPI-C" function int sp_top_first_read_take(
    input int sector,
    input int below
  );
  import "DPI-C" function void sp_top_spacing_expect(
    input int cycles,
    input int sos_cycles
  );
  import "DPI-C" function void sp_top_pool_expect(input int tag);
  import "DPI-C" function void sp_top_overflow_expect(input int sector);
  import "DPI-C" function void sp_top_pool_event(
    input int rst_n,
    input int valid,
    input int tag
  );
  import "DPI-C" function void sp_top_llr_loss(input int allowed);
  import "DPI-C" function void sp_top_llr_drop(
    input int rst_n,
    input int valid,
    input int tag
  );
  // noise statistics, asperity detection and the llr model
  import "DPI-C" function void sp_noise_configure(
    input int llr_model,
    input int converge_zone,
    input int converge_after,
    input int asperities,
    input int unfreeze_within,
    input int expect_none
  );
  import "DPI-C" function void sp_noise_expect(
    input int min_withheld,
    input int min_lost
  );
  import "DPI-C" function void sp_noise_expect_gear(
    input int min_coarse,
    input int min_fine,
    input int min_regear,
    input int min_fresh
  );
  import "DPI-C" function void sp_noise_probe(
    input int ns_valid,
    input int ns_dec,
    input int ns_keep,
    input int ns_first,
    input int ns_last,
    input int ns_tag,
    input int pool_event
  );
  import "DPI-C" function void sp_noise_results(
    input int wb_valid,
    input int wb_seq,
    input bit [79:0] wb_p1,
    input bit [79:0] wb_p2,
    input bit [55:0] wb_var,
    input int stat_valid,
    input int stat_seq,
    input int stat_zone,
    input int stat_snr,
    input int stat_bits,
    input bit [191:0] stat_mse,
    input int evt_done,
    input int evt_discard,
    input int evt_withheld,
    input int evt_ta
  );
  import "DPI-C" function int sp_regs_list(
    input  int index,
    output int addr,
    output int access,
    output int reset
  );
  import "DPI-C" function void sp_top_zone_counts(
    input  int zone,
    output int generation,
    output int records,
    output int epoch
  );
  import "DPI-C" function int sp_script_count();
  import "DPI-C" function int sp_script_entry(
    input  int index,
    output int kind,
    output int addr,
    output int data,
    output int cycle
  );

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        adc_valid = 1'b0;
  logic [23:0] adc_data = '0;
  logic        read_gate = 1'b0;
  logic [ 7:0] sector_tag = '0;
  logic [ 1:0] sector_zone = '0;
  logic [ 6:0] afe_vga_code;
  logic [ 6:0] afe_offset_code;

  logic        m_axis_llr_tvalid;
  logic        m_axis_llr_tready;
  logic [31:0] m_axis_llr_tdata;
  logic [ 3:0] m_axis_llr_tkeep;
  logic        m_axis_llr_tlast;
  logic [15:0] m_axis_llr_tuser;
  logic        m_axis_rllr_tvalid;
  logic        m_axis_rllr_tready;
  logic [31:0] m_axis_rllr_tdata;
  logic [ 3:0] m_axis_rllr_tkeep;
  logic        m_axis_rllr_tlast;
  logic [15:0] m_axis_rllr_tuser;
  logic        s_axis_ext_tvalid = 1'b0;
  logic        s_axis_ext_tready;
  logic [31:0] s_axis_ext_tdata = '0;
  logic [ 3:0] s_axis_ext_tkeep = 4'hf;
  logic        s_axis_ext_tlast = 1'b0;
  logic [15:0] s_axis_ext_tuser = '0;

  logic [11:0] s_apb_paddr = '0;
  logic        s_apb_psel = 1'b0;
  logic        s_apb_penable = 1'b0;
  logic        s_apb_pwrite = 1'b0;
  logic [31:0] s_apb_pwdata = '0;
  logic [ 3:0] s_apb_pstrb = '0;
  logic [ 2:0] s_apb_pprot = '0;
  logic        s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic        s_apb_pslverr;
  logic        irq;

  // the decoder model drives the extrinsic port when the case has replay lines
  logic        ldpc_tvalid;
  logic [31:0] ldpc_tdata;
  logic [ 3:0] ldpc_tkeep;
  logic        ldpc_tlast;
  logic [15:0] ldpc_tuser;
  wire         ext_tvalid = ldpc.active ? ldpc_tvalid : s_axis_ext_tvalid;
  wire  [31:0] ext_tdata = ldpc.active ? ldpc_tdata : s_axis_ext_tdata;
  wire  [ 3:0] ext_tkeep = ldpc.active ? ldpc_tkeep : s_axis_ext_tkeep;
  wire         ext_tlast = ldpc.active ? ldpc_tlast : s_axis_ext_tlast;
  wire  [15:0] ext_tuser = ldpc.active ? ldpc_tuser : s_axis_ext_tuser;
  logic        rllr_sink_tready;
  logic        ldpc_rllr_hold;
  logic        ldpc_llr_hold;
  assign m_axis_rllr_tready = rllr_sink_tready && !ldpc_rllr_hold;

  // the line sink can be held off ahead of a reset, so that the line fifo fills
  logic llr_sink_tready;
  logic llr_hold = 1'b0;
  assign m_axis_llr_tready = llr_sink_tready && !llr_hold;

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
      .m_axis_llr_tvalid (m_axis_llr_tvalid),
      .m_axis_llr_tready (m_axis_llr_tready),
      .m_axis_llr_tdata  (m_axis_llr_tdata),
      .m_axis_llr_tkeep  (m_axis_llr_tkeep),
      .m_axis_llr_tlast  (m_axis_llr_tlast),
      .m_axis_llr_tuser  (m_axis_llr_tuser),
      .m_axis_rllr_tvalid(m_axis_rllr_tvalid),
      .m_axis_rllr_tready(m_axis_rllr_tready),
      .m_axis_rllr_tdata (m_axis_rllr_tdata),
      .m_axis_rllr_tkeep (m_axis_rllr_tkeep),
      .m_axis_rllr_tlast (m_axis_rllr_tlast),
      .m_axis_rllr_tuser (m_axis_rllr_tuser),
      .s_axis_ext_tvalid (ext_tvalid),
      .s_axis_ext_tready (s_axis_ext_tready),
      .s_axis_ext_tdata  (ext_tdata),
      .s_axis_ext_tkeep  (ext_tkeep),
      .s_axis_ext_tlast  (ext_tlast),
      .s_axis_ext_tuser  (ext_tuser),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_pprot       (s_apb_pprot),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .irq               (irq)
  );

  tb_axis_sink #(
      .LINE(1'b1)
  ) llr_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .hold  (ldpc_llr_hold),
      .tvalid(m_axis_llr_tvalid && !llr_hold),
      .tready(llr_sink_tready),
      .tdata (m_axis_llr_tdata),
      .tkeep (m_axis_llr_tkeep),
      .tlast (m_axis_llr_tlast),
      .tuser (m_axis_llr_tuser)
  );

  tb_axis_sink #(
      .LINE     (1'b0),
      .STALL_ARG("rstall")
  ) rllr_sink (
      .clk   (clk),
      .rst_n (rst_n),
      .hold  (1'b0),
      .tvalid(m_axis_rllr_tvalid),
      .tready(rllr_sink_tready),
      .tdata (m_axis_rllr_tdata),
      .tkeep (m_axis_rllr_tkeep),
      .tlast (m_axis_rllr_tlast),
      .tuser (m_axis_rllr_tuser)
  );

  tb_ldpc ldpc (
      .clk         (clk),
      .rst_n       (rst_n),
      .fr_valid    (dut.fr_valid),
      .fr_data     (dut.fr_data),
      .fr_sb       (dut.fr_sb),
      .fr_desc     (dut.fr_desc),
      .llr_tvalid  (m_axis_llr_tvalid),
      .llr_tready  (m_axis_llr_tready),
      .llr_tdata   (m_axis_llr_tdata),
      .llr_tkeep   (m_axis_llr_tkeep),
      .llr_tlast   (m_axis_llr_tlast),
      .llr_tuser   (m_axis_llr_tuser),
      .rllr_tvalid (m_axis_rllr_tvalid),
      .rllr_tready (m_axis_rllr_tready),
      .rllr_tdata  (m_axis_rllr_tdata),
      .rllr_tkeep  (m_axis_rllr_tkeep),
      .rllr_tlast  (m_axis_rllr_tlast),
      .rllr_tuser  (m_axis_rllr_tuser),
      .ext_tvalid  (ldpc_tvalid),
      .ext_tready  (s_axis_ext_tready),
      .ext_tdata   (ldpc_tdata),
      .ext_tkeep   (ldpc_tkeep),
      .ext_tlast   (ldpc_tlast),
      .ext_tuser   (ldpc_tuser),
      .rllr_hold   (ldpc_rllr_hold),
      .llr_hold    (ldpc_llr_hold),
      .llr_overflow(dut.evt_llr_overflow),
      .replay_end  (dut.u_detector_bank.replay_end),
      .llr_drop    (dut.u_detector_bank.evt_llr_drop),
      .llr_drop_tag(dut.u_detector_bank.evt_llr_drop_tag),
      .apb_done    (s_apb_psel && s_apb_penable && s_apb_pready),
      .apb_write   (s_apb_pwrite),
      .apb_addr    (s_apb_paddr),
      .apb_wdata   (s_apb_pwdata),
      .apb_rdata   (s_apb_prdata)
  );

  tb_llr_order #(
      .STREAM(0)
  ) llr_order (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tkeep (m_axis_llr_tkeep),
      .tlast (m_axis_llr_tlast),
      .tuser (m_axis_llr_tuser)
  );

  tb_llr_order #(
      .STREAM(1)
  ) rllr_order (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_rllr_tvalid),
      .tready(m_axis_rllr_tready),
      .tkeep (m_axis_rllr_tkeep),
      .tlast (m_axis_rllr_tlast),
      .tuser (m_axis_rllr_tuser)
  );

  // scripted apb transfers: a start cycle of -1 means as soon as the bus is free
  typedef struct packed {
    int          start;
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } apb_request_t;

  localparam int BOOT_CYCLES = 16;
  // cycles from a gate fall until the front end has written back and holds its codes
  localparam int HOLD_CYCLES = 16;

  string        test_name;
  string        run_name;
  string        case_path;
  string        channel_fields;
  int           run_cycles;
  int           cycle = 0;
  int           reset_at = -1;
  int           reset_cycles = 3;
  int           want_llr = 1;
  int           first_sector = 0;
  int           reset_end = 0;
  int           end_count = 0;
  int           mark_margin = 0;
  int           failures = 0;
  bit           running = 1'b0;
  apb_request_t apb_queue         [$];
  int           apb_phase = 0;
  int           apb_wait = 0;
  int           apb_done = 0;
  int           apb_late = 0;
  int           poll_addr         [$];
  int           poll_next = 0;
  int           poll_every = 64;
  int           reset_from = 0;
  int           reset_until = BOOT_CYCLES;
  int           ext_offered = 0;
  int           ext_accepted = -1;
  int           ext_reset_first = 0;
  int           ext_reset_late = 0;
  int           reset_low = 0;
  int           reset_low_first = -1;
  int           reset_apb = 0;
  int           apb_start = -1;
  int           reset_apb_done = -1;
  int           reset_full = 0;
  int           reset_full_level = -1;
  int           llr_after_reset = -1;
  int           reset_zone = -1;
  int           zone_generation = 0;
  int           zone_records = 0;
  int           zone_epoch = 0;
  int           llr_model = 0;
  int           converge_zone = -1;
  int           converge_after = 0;
  int           asperities = -1;
  int           unfreeze_within = 0;
  int           expect_none = -1;
  int           min_withheld = -1;
  int           min_lost = -1;
  int           max_slips = -1;
  int           spacing = -1;
  int           sos_spacing = -1;
  int           pool_drop = -1;
  int           llr_overflow = -1;
  int           llr_loss = 0;
  int           min_coarse = -1;
  int           min_fine = -1;
  int           min_regear = -1;
  int           min_fresh = -1;
  real          channel_phase;
  int           channel_seed;
  real          acq_limit = -1.0;
  int           first_reads = 0;

  initial forever #1 clk = ~clk;

  function automatic void apb_push(input int start, input bit write, input int addr, input int data,
                                   input int strb);
    apb_request_t request;
    int place = apb_queue.size();
    request.start = start;
    request.write = write;
    request.addr  = addr[11:0];
    request.data  = data;
    request.strb  = write ? strb[3:0] : 4'h0;
    // timed transfers keep their order by start cycle behind the untimed ones
    if (start >= 0) begin
      while (place > 0 && apb_queue[place-1].start > start) place--;
    end
    apb_queue.insert(place, request);
  endfunction

  // channel drive, stream observation and the apb engine, every cycle
  always @(posedge clk) begin
    int valid, gate, tag, zone, word;
    apb_request_t request;
    if (running) begin
      sp_noise_probe(int'(dut.ns_valid), int'(dut.ns_dec), int'(dut.ns_keep), int'(dut.ns_first),
                     int'(dut.ns_last), int'(dut.ns_tag), int'(dut.evt_pool_exhausted));
      sp_noise_results(int'(dut.wb_ns_valid), int'(dut.wb_ns_seq), dut.wb_ns_p1, dut.wb_ns_p2,
                       dut.wb_ns_var, int'(dut.ns_stat_valid), int'(dut.ns_stat_seq),
                       int'(dut.ns_stat_zone), int'(dut.ns_stat_snr), int'(dut.ns_stat_bits),
                       dut.ns_stat_mse, int'(dut.evt_ns_done), int'(dut.evt_ns_discard),
                       int'(dut.evt_ns_withheld), int'(dut.evt_ta));
      sp_top_cycle(int'(rst_n), int'(adc_valid), int'(adc_data), int'(read_gate), int'(sector_tag),
                   int'(sector_zone), int'(afe_vga_code), int'(afe_offset_code), int'(dut.fe_valid),
                   int'(dut.fe_data), int'(dut.fe_erase), int'(dut.fe_sb), int'(dut.fe_afe_step),
                   int'(dut.tr_valid), int'(dut.tr_count), longint'(dut.tr_data), int'(dut.tr_erase),
                   int'(dut.tr_track), int'(dut.tr_sb), int'(dut.eq_valid), int'(dut.eq_count),
                   longint'(dut.eq_data), int'(dut.eq_dec), int'(dut.eq_sb), longint'(dut.eq_desc),
                   int'(dut.te_valid), int'(dut.te_seq), int'(dut.te_error), int'(dut.te_count),
                   int'(dut.dd_valid), int'(dut.dd_seq), int'(dut.dd_dc_error), int'(dut.dd_agc_error),
                   int'(dut.al_valid), int'(dut.al_data), int'(dut.al_dec), int'(dut.al_sb),
                   longint'(dut.al_desc), int'(dut.fr_valid), int'(dut.fr_data), int'(dut.fr_sb),
                   longint'(dut.fr_desc), int'(s_apb_psel), int'(s_apb_penable), int'(s_apb_pwrite),
                   int'(s_apb_paddr), int'(s_apb_pwdata), int'(s_apb_pstrb), int'(s_apb_pready),
                   int'(s_apb_prdata), int'(s_apb_pslverr), int'(irq));
      sp_top_instants(int'(rst_n), int'(dut.tr_valid), int'(dut.tr_count), int'(dut.tr_index),
                      longint'(dut.tr_mu), int'(dut.tr_sb));
      sp_top_pool_event(int'(rst_n), int'(dut.evt_pool_exhausted), int'(dut.evt_pool_tag));
      sp_top_llr_drop(int'(rst_n), int'(dut.u_detector_bank.evt_llr_drop),
                      int'(dut.u_detector_bank.evt_llr_drop_tag));
      word = sp_adc_cycle(int'(afe_vga_code), int'(afe_offset_code), valid, gate, tag, zone);
      adc_valid   <= valid[0];
      adc_data    <= word[23:0];
      read_gate   <= gate[0];
      sector_tag  <= tag[7:0];
      sector_zone <= zone[1:0];
      cycle++;

      // cycles whose closing edge sees rst_n low, after the first release
      if (!rst_n && cycle > BOOT_CYCLES) begin
        if (reset_low == 0) reset_low_first = cycle - 1;
        reset_low++;
      end

      // line fifo level and register model state in the last cycle before the reset
      if (reset_from > 0 && cycle == reset_from) begin
        reset_full_level = int'(dut.u_detector_bank.u_llr_out.count);
        if (reset_zone >= 0)
          sp_top_zone_counts(reset_zone, zone_generation, zone_records, zone_epoch);
      end

      // tag of the first line beat after the release
      if (reset_from > 0 && cycle > reset_until && llr_after_reset < 0 && m_axis_llr_tvalid &&
          m_axis_llr_tready) begin
        llr_after_reset = int'(m_axis_llr_tuser[7:0]);
      end

      // reset window, beats taken while it lasts, and one extrinsic beat offered from the first
      // cycle after it
      rst_n <= !(cycle >= reset_from && cycle < reset_until);
      llr_hold <= reset_full > 0 && cycle >= BOOT_CYCLES + reset_at - reset_full &&
          (reset_from == 0 || cycle < reset_until);
      if (s_axis_ext_tvalid && s_axis_ext_tready) begin
        if (!rst_n) begin
          if (cycle - 1 == reset_from) ext_reset_first++;
          else ext_reset_late++;
        end else if (ext_offered == 2 && ext_accepted < 0) begin
          ext_accepted = cycle - 1;
          s_axis_ext_tvalid <= 1'b0;
          s_axis_ext_tlast  <= 1'b0;
        end
      end
      if (ext_offered == 1 && cycle == reset_until) begin
        ext_offered = 2;
        s_axis_ext_tvalid <= 1'b1;
        s_axis_ext_tlast  <= 1'b1;
        s_axis_ext_tuser  <= 16'h00ee;
      end

      // apb: a setup phase, then an access phase held until pready
      if (apb_phase == 1) begin
        apb_phase = 2;
        s_apb_penable <= 1'b1;
      end else if (apb_phase == 2) begin
        apb_wait++;
        if (s_apb_pready || apb_wait > 64) begin
          if (!s_apb_pready) begin
            $error("apb: no pready within 64 cycles at address 0x%h", s_apb_paddr);
            failures++;
          end
          apb_phase = 0;
          apb_done++;
          if (reset_apb != 0 && reset_from > 0 && apb_start == reset_from - 1)
            reset_apb_done = cycle - 1;
          s_apb_psel    <= 1'b0;
          s_apb_penable <= 1'b0;
        end
      end
      if (apb_phase == 0 && apb_queue.size() > 0 && apb_queue[0].start <= cycle &&
          (apb_queue[0].start >= 0 || !(cycle >= reset_from && cycle < reset_until))) begin
        request = apb_queue.pop_front();
        if (request.start >= 0 && request.start != cycle) begin
          $display("APB: transfer for cycle %0d started in cycle %0d", request.start, cycle);
          apb_late++;
        end
        apb_phase = 1;
        apb_wait  = 0;
        apb_start = request.start;
        s_apb_psel    <= 1'b1;
        s_apb_penable <= 1'b0;
        s_apb_paddr   <= request.addr;
        s_apb_pwrite  <= request.write;
        s_apb_pwdata  <= request.data;
        s_apb_pstrb   <= request.strb;
      end
    end
  end

  task automatic apb_wait_idle();
    while (apb_queue.size() > 0 || apb_phase != 0) @(posedge clk);
  endtask

  // first reads with a VGA_INIT below the held code. in the gap after a sector, TR_LAST_FIT is read
  // when the sector is measured, and the next sector's zone settings are written from the code that
  // the model holds there
  task automatic run_first_reads();
    int sectors = sp_sector_count();
    for (int i = 0; i < sectors; i++) begin
      int fall;
      do begin
        @(posedge clk);
        fall = sp_sector_field(i, "fall_cycle");
      end while (fall < 0 || cycle < fall + HOLD_CYCLES);
      if (sp_sector_field(i, "measure") > 0) apb_push(-1, 0, 'h1c0, 0, 0);
      if (i + 1 < sectors && sp_sector_field(i + 1, "vga_below") >= 0) begin
        int base = 'h400 + 'h100 * sp_sector_field(i + 1, "zone");
        int vga_init = sp_top_first_read_take(i + 1, sp_sector_field(i + 1, "vga_below"));
        if (vga_init < 0) begin
          $display("ACQUISITION: sector %0d: VGA_INIT %0d below code 0", i + 1, vga_init);
          failures++;
        end
        apb_push(-1, 1, base, vga_init, 15);
        apb_push(-1, 1, base + 'h20, 0, 15);
        apb_push(-1, 1, base + 'h30, 0, 15);
        apb_push(-1, 1, 'h00c, 1 << sp_sector_field(i + 1, "zone"), 15);
        apb_wait_idle();
        if (sp_sector_field(i + 1, "rise_cycle") >= 0) begin
          $display("ACQUISITION: sector %0d: zone settings written by cycle %0d, after the gate rose in cycle %0d",
                   i + 1, cycle, sp_sector_field(i + 1, "rise_cycle"));
          failures++;
        end
      end
    end
  endtask

  // reset values and access types: every listed register, undefined and unaligned addresses
  task automatic run_register_sweep();
    int addr, access, reset;
    int undefined[] = '{
        'h014,
        'h01c,
        'h028,
        'h03c,
        'h054,
        'h0fc,
        'h118,
        'h11c,
        'h134,
        'h1fc,
        'h200,
        'h3fc,
        'h418,
        'h430,
        'h484,
        'h4c8,
        'h4fc,
        'h818,
        'h8fc,
        'hc00,
        'hffc,
        'h001,
        'h006,
        'h403,
        'h802,
        'h10e
    };
    for (int i = 0; sp_regs_list(i, addr, access, reset) != 0; i++) apb_push(-1, 0, addr, 0, 0);
    for (int i = 0; sp_regs_list(i, addr, access, reset) != 0; i++) begin
      apb_push(-1, 1, addr, 32'hffff_ffff, $urandom_range(1, 15));
      apb_push(-1, 0, addr, 0, 0);
      apb_push(-1, 1, addr, 32'h0000_0000, 15);
      apb_push(-1, 0, addr, 0, 0);
      apb_push(-1, 1, addr, 32'h5a5a_a5a5, 15);
      apb_push(-1, 0, addr, 0, 0);
      if (access == 0) apb_push(-1, 1, addr, reset, 15);
      apb_wait_idle();
    end
    foreach (undefined[i]) begin
      apb_push(-1, 0, undefined[i], 0, 0);
      apb_push(-1, 1, undefined[i], 32'hffff_ffff, 15);
    end
    apb_wait_idle();
    $display("registers: sweep of the register map done");
  endtask

  // the host writes the case's settings again after a reset, behind the timed read
  task automatic reapply_settings();
    int kind, addr, data, start;
    for (int i = 0; i < sp_script_count(); i++) begin
      void'(sp_script_entry(i, kind, addr, data, start));
      if (kind == 0) apb_push(-1, 1, addr, data, 15);
    end
  endtask

  // a reset in mid-traffic, then an apb read and an extrinsic beat in the first cycle after it.
  // without the decoder model, a packet of an unknown tag is draining when the reset starts and
  // stays on the port through the reset.
  task automatic run_reset_test();
    while (cycle < reset_until + reset_at) @(posedge clk);
    if (reset_zone >= 0) begin
      apb_push(-1, 0, 'h010, 0, 0);
      apb_push(-1, 0, 'h1c4, 0, 0);
    end
    apb_wait_idle();
    if (!ldpc.active) begin
      s_axis_ext_tvalid <= 1'b1;
      s_axis_ext_tlast  <= 1'b0;
      s_axis_ext_tuser  <= 16'h00ed;
      reset_from = cycle + 8;
    end else begin
      reset_from = cycle + 2;
    end
    reset_until = reset_from + reset_cycles;
    reset_end   = reset_until;
    ext_offered = 1;
    if (reset_apb != 0) apb_push(reset_from - 1, 1, 'h004, 32'h5a5a_a5a5, 15);
    apb_push(reset_until, 0, 'h000, 0, 0);
    if (reset_apb != 0) apb_push(-1, 0, 'h004, 0, 0);
    reapply_settings();
    while (cycle <= reset_until + 1) @(posedge clk);
  endtask

  initial begin
    int kind, addr, data, start;
    if (!$value$plusargs("test=%s", test_name)) test_name = "stream";
    if (!$value$plusargs("name=%s", run_name)) run_name = test_name;
    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "no +case given");
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    void'($value$plusargs("reset_apb=%d", reset_apb));
    void'($value$plusargs("reset_full=%d", reset_full));
    void'($value$plusargs("reset_zone=%d", reset_zone));
    void'($value$plusargs("llr=%d", want_llr));
    void'($value$plusargs("end_count=%d", end_count));
    void'($value$plusargs("mark_margin=%d", mark_margin));
    void'($value$plusargs("poll_every=%d", poll_every));
    if (poll_every < 1) $fatal(1, "+poll_every must be at least 1");
    void'($value$plusargs("llr_model=%d", llr_model));
    void'($value$plusargs("converge_zone=%d", converge_zone));
    void'($value$plusargs("converge_after=%d", converge_after));
    void'($value$plusargs("asperities=%d", asperities));
    void'($value$plusargs("unfreeze_within=%d", unfreeze_within));
    void'($value$plusargs("expect_none=%d", expect_none));
    void'($value$plusargs("min_withheld=%d", min_withheld));
    void'($value$plusargs("min_lost=%d", min_lost));
    if ($value$plusargs("max_slips=%d", max_slips)) sp_top_slip_limit(max_slips);
    if ($value$plusargs("acq_limit=%f", acq_limit)) sp_top_first_read_limit(acq_limit);
    void'($value$plusargs("spacing=%d", spacing));
    void'($value$plusargs("sos_spacing=%d", sos_spacing));
    sp_top_spacing_expect(spacing, sos_spacing);
    if ($value$plusargs("pool_drop=%d", pool_drop)) sp_top_pool_expect(pool_drop);
    if ($value$plusargs("llr_overflow=%d", llr_overflow)) sp_top_overflow_expect(llr_overflow);
    if ($value$plusargs("llr_loss=%d", llr_loss)) sp_top_llr_loss(llr_loss);
    void'($value$plusargs("min_coarse=%d", min_coarse));
    void'($value$plusargs("min_fine=%d", min_fine));
    void'($value$plusargs("min_regear=%d", min_regear));
    void'($value$plusargs("min_fresh=%d", min_fresh));
    sp_noise_configure(llr_model, converge_zone, converge_after, asperities, unfreeze_within, expect_none);
    sp_noise_expect(min_withheld, min_lost);
    sp_noise_expect_gear(min_coarse, min_fine, min_regear, min_fresh);
    sp_channel_defaults();
    if ($value$plusargs("channel=%s", channel_fields) && sp_channel_override(channel_fields) != 0)
      $fatal(1, "+channel=%s not understood", channel_fields);
    if ($value$plusargs("channel_phase=%f", channel_phase) &&
        sp_channel_override($sformatf("phase=%g", channel_phase)) != 0)
      $fatal(1, "+channel_phase not taken");
    if ($value$plusargs("channel_seed=%d", channel_seed) &&
        sp_channel_override($sformatf("seed=%0d", channel_seed)) != 0)
      $fatal(1, "+channel_seed not taken");
    run_cycles = sp_case_load(case_path);
    if (run_cycles <= 0) $fatal(1, "case %s: %s", case_path, sp_case_error());
    if (sp_top_begin($test$plusargs("fir_check") ? 1 : 0) != 0)
      $fatal(1, "sample-path models did not start");

    // the first word after the release was quantized with codes from eight cycles before
    running = 1'b1;
    while (cycle < reset_until) @(posedge clk);

    // case script: settings first, then transfers tied to sector starts
    if (test_name == "registers") run_register_sweep();
    for (int i = 0; i < sp_script_count(); i++) begin
      void'(sp_script_entry(i, kind, addr, data, start));
      if (kind == 0) apb_push(-1, 1, addr, data, 15);
      if (kind == 1) poll_addr.push_back(addr);
    end
    for (int i = 0; i < sp_script_count(); i++) begin
      void'(sp_script_entry(i, kind, addr, data, start));
      if (kind == 2) apb_push(start - 1, 1, addr, data, 15);
    end

    if (test_name == "reset") begin
      if (reset_at < 0) $fatal(1, "reset test needs +reset_at");
      run_reset_test();
    end
    for (int i = 0; i < sp_sector_count(); i++)
      first_reads += sp_sector_field(i, "vga_below") >= 0 || sp_sector_field(i, "measure") > 0;
    if (first_reads > 0) begin
      fork
        run_first_reads();
      join_none
    end

    // polled registers are read in turn while the run lasts
    while (cycle < run_cycles) begin
      @(posedge clk);
      if (poll_addr.size() > 0 && cycle % poll_every == 0 && apb_queue.size() == 0 && apb_phase == 0) begin
        apb_push(-1, 0, poll_addr[poll_next], 0, 0);
        poll_next = (poll_next + 1) % poll_addr.size();
      end
    end
    apb_wait_idle();
    if (test_name == "reset") begin
      // sectors cut by the reset are not checked
      for (int i = 0; i < sp_sector_count(); i++) begin
        if (sp_sector_field(i, "rise_cycle") <= reset_end) first_sector = i + 1;
      end
    end
    $display("apb: %0d transfers", apb_done);
    if (test_name == "reset") begin
      // tready is low in the first cycle after the release and the lookup takes two cycles
      if (ext_accepted != reset_end + 2) begin
        $display(
            "RESET: extrinsic beat offered in cycle %0d, first cycle after the release, accepted in %0d, expected %0d",
            reset_end, ext_accepted, reset_end + 2);
        failures++;
      end else begin
        $display("reset: extrinsic beat offered in the first cycle after the release, accepted in the third");
      end

      if (reset_low != reset_cycles || reset_low_first != reset_from) begin
        $display("RESET: rst_n low for %0d cycles from cycle %0d, expected %0d from cycle %0d",
                 reset_low, reset_low_first, reset_cycles, reset_from);
        failures++;
      end else begin
        $display("reset: rst_n low for %0d cycles from cycle %0d", reset_low, reset_low_first);
      end

      // an access phase in the first cycle of the reset completes at its edge
      if (reset_apb != 0) begin
        if (reset_apb_done != reset_from) begin
          $display("RESET: write set up before the reset completed in cycle %0d, expected %0d",
                   reset_apb_done, reset_from);
          failures++;
        end else begin
          $display("reset: write set up before the reset completed in its first cycle");
        end
      end

      // the line fifo is emptied, so the first beat after the release opens a sector read after it
      if (reset_full > 0) begin
        if (reset_full_level < 1023) begin
          $display("RESET: line fifo held %0d beats before the reset, the case needs 1023 or more",
                   reset_full_level);
          failures++;
        end else if (first_sector >= sp_sector_count()) begin
          $display("RESET: no sector read after the release");
          failures++;
        end else if (llr_after_reset != sp_sector_field(first_sector, "tag")) begin
          $display("RESET: first line beat after the release has tag %0d, expected %0d",
                   llr_after_reset, sp_sector_field(first_sector, "tag"));
          failures++;
        end else begin
          $display("reset: line fifo held %0d beats, first beat after the release has tag %0d",
                   reset_full_level, llr_after_reset);
        end
      end

      // the case must bring the zone's counters off zero before the reset
      if (reset_zone >= 0) begin
        if (zone_generation == 0 || zone_records == 0 || zone_epoch == 0) begin
          $display("RESET: zone %0d generation %0d, records %0d, epoch %0d, expected nonzero",
                   reset_zone, zone_generation, zone_records, zone_epoch);
          failures++;
        end else begin
          $display("reset: zone %0d generation %0d, records %0d, epoch %0d before the reset",
                   reset_zone, zone_generation, zone_records, zone_epoch);
        end
      end

      // tready keeps its value for the first cycle of the reset, and the drain had it high
      if (!ldpc.active && (ext_reset_first != 1 || ext_reset_late != 0)) begin
        $display("RESET: %0d extrinsic beats accepted in the first cycle of the reset and %0d later in it, expected 1 and 0",
                 ext_reset_first, ext_reset_late);
        failures++;
      end else if (!ldpc.active) begin
        $display("reset: extrinsic beats offered through the reset, one accepted in its first cycle");
      end
    end
    if (apb_late != 0) begin
      $display("APB: %0d transfers missed their cycle", apb_late);
      failures++;
    end
    failures += ldpc.report();
    failures += sp_top_end(want_llr, first_sector, end_count, mark_margin);
    if (failures != 0) begin
      $display("FAIL %s (%0d failures)", run_name, failures);
      $fatal(1, "test failed");
    end
    $display("PASS %s", run_name);
    $finish;
  end

  bind wrc_top tb_axis_checker #(
      .NAME("m_axis_llr"),
      .DUT_IS_SOURCE(1'b1),
      .LENGTH_FLAG(1'b0)
  ) llr_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_llr_tvalid),
      .tready(m_axis_llr_tready),
      .tdata (m_axis_llr_tdata),
      .tkeep (m_axis_llr_tkeep),
      .tlast (m_axis_llr_tlast),
      .tuser (m_axis_llr_tuser)
  );

  bind wrc_top tb_axis_checker #(
      .NAME("m_axis_rllr"),
      .DUT_IS_SOURCE(1'b1),
      .LENGTH_FLAG(1'b1)
  ) rllr_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(m_axis_rllr_tvalid),
      .tready(m_axis_rllr_tready),
      .tdata (m_axis_rllr_tdata),
      .tkeep (m_axis_rllr_tkeep),
      .tlast (m_axis_rllr_tlast),
      .tuser (m_axis_rllr_tuser)
  );

  bind wrc_top tb_axis_checker #(
      .NAME("s_axis_ext"),
      .DUT_IS_SOURCE(1'b0),
      .LENGTH_FLAG(1'b0)
  ) ext_checker (
      .clk   (clk),
      .rst_n (rst_n),
      .tvalid(s_axis_ext_tvalid),
      .tready(s_axis_ext_tready),
      .tdata (s_axis_ext_tdata),
      .tkeep (s_axis_ext_tkeep),
      .tlast (s_axis_ext_tlast),
      .tuser (s_axis_ext_tuser)
  );

  bind wrc_top tb_apb_checker apb_checker (
      .clk            (clk),
      .rst_n          (rst_n),
      .paddr          (s_apb_paddr),
      .psel           (s_apb_psel),
      .penable        (s_apb_penable),
      .pwrite         (s_apb_pwrite),
      .pwdata         (s_apb_pwdata),
      .pstrb          (s_apb_pstrb),
      .pready         (s_apb_pready),
      .prdata         (s_apb_prdata),
      .pslverr        (s_apb_pslverr),
      .irq            (irq),
      .afe_vga_code   (afe_vga_code),
      .afe_offset_code(afe_offset_code)
  );

endmodule
