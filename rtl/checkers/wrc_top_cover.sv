module wrc_top_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        adc_valid,
    input logic        read_gate,
    input logic        m_axis_llr_tvalid,
    input logic        m_axis_llr_tready,
    input logic        m_axis_llr_tlast,
    input logic [15:0] m_axis_llr_tuser,
    input logic        m_axis_rllr_tvalid,
    input logic        m_axis_rllr_tready,
    input logic        m_axis_rllr_tlast,
    input logic        s_axis_ext_tvalid,
    input logic        s_axis_ext_tready,
    input logic        s_axis_ext_tlast,
    input logic        s_apb_psel,
    input logic        irq,
    input logic        sos_pulse,
    input logic [ 1:0] sos_zone,
    input logic [ 3:0] zone_freq_learned,
    input logic        wb_eq_valid,
    input logic        cfg_eq_adapt_taps,
    input logic [15:0] cfg_codeword_length,
    input logic        tr_track,
    input logic        evt_ta,
    input logic        evt_alternate,
    input logic        evt_abort,
    input logic        evt_abort_early,
    input logic        evt_llr_overflow,
    input logic        evt_llr_drop,
    input logic        res_valid,
    input logic [ 1:0] res_code,
    input logic [ 2:0] res_seq,
    input logic        wb_tr_valid,
    input logic [ 2:0] wb_tr_seq,
    input logic        evt_ns_discard,
    input logic        rb_valid,
    input logic        rb_ready,
    input logic        ns_valid,
    input logic        ns_first,
    input logic        ns_last,
    input logic        eq_valid,
    input logic [ 2:0] eq_count,
    input logic [21:0] eq_sb,
    input logic [ 7:0] cfg_al_skip,
    input logic        codeword_found,
    input logic [15:0] codeword_start,
    input logic [15:0] codeword_length
);

  localparam int TUSER_ABORT = 12;
  localparam int TUSER_OVERFLOW = 13;
  localparam logic [15:0] CODEWORD_MAX = 16'd36864;
  localparam logic [15:0] GATE_WAIT = 16'd64;
  localparam logic [15:0] IDLE_WAIT = 16'd400;
  localparam int SB_SOS = 0;
  localparam logic [7:0] SKIP_MIN = 8'd5;

  logic llr_open;
  logic rllr_open;
  logic ext_open;
  logic llr_close;
  logic rllr_beat;
  logic [15:0] gate_cycles;
  logic [15:0] idle_cycles;
  logic [ 1:0] zone_before;
  logic        zone_seen;
  logic [ 7:0] result_failed;

  assign llr_close = m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tlast;
  assign rllr_beat = m_axis_rllr_tvalid && m_axis_rllr_tready;

  // packets open on each stream
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      llr_open <= 1'b0;
      rllr_open <= 1'b0;
      ext_open <= 1'b0;
    end else begin
      if (m_axis_llr_tvalid && m_axis_llr_tready) llr_open <= !m_axis_llr_tlast;
      if (rllr_beat) rllr_open <= !m_axis_rllr_tlast;
      if (s_axis_ext_tvalid && s_axis_ext_tready) ext_open <= !s_axis_ext_tlast;
    end
  end

  // cycles with the gate high, and with it low since its fall
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gate_cycles <= '0;
      idle_cycles <= '0;
    end else begin
      gate_cycles <= read_gate ? gate_cycles + 16'(gate_cycles != 16'hffff) : '0;
      idle_cycles <= read_gate ? '0 : idle_cycles + 16'(idle_cycles != 16'hffff);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zone_before <= '0;
      zone_seen <= 1'b0;
    end else if (sos_pulse) begin
      zone_before <= sos_zone;
      zone_seen <= 1'b1;
    end
  end

  // sectors whose framer result was a miss or an abort, by sequence number
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      result_failed <= '0;
    end else if (res_valid) begin
      result_failed[res_seq] <= res_code != 2'd0;
    end
  end

  // the aligner packs the groups into words before the framer finds the codeword, so the group
  // of the last bit is found on eq_ at sample skip + start + length - 1 of the sector
  logic [17:0] end_sample;
  logic [17:0] eq_samples;
  logic        end_armed;
  logic        end_group;
  logic [ 7:0] skip;
  assign skip = (cfg_al_skip < SKIP_MIN) ? SKIP_MIN : cfg_al_skip;
  assign end_group = eq_valid && end_armed && !eq_sb[SB_SOS] && end_sample < eq_samples + 18'(eq_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_sample <= '0;
      eq_samples <= '0;
      end_armed <= 1'b0;
    end else begin
      if (eq_valid) begin
        eq_samples <= eq_sb[SB_SOS] ? 18'(eq_count) : eq_samples + 18'(eq_count);
      end
      if (codeword_found) begin
        end_sample <= 18'(skip) + 18'(codeword_start) + 18'(codeword_length) - 18'd1;
        end_armed <= 1'b1;
      end else if (end_group || (eq_valid && eq_sb[SB_SOS])) begin
        end_armed <= 1'b0;
      end
    end
  end

  // reset in mid-traffic, every stream
  c_reset_adc_stream :
  cover property (@(posedge clk) rst_n && read_gate && adc_valid ##1 !rst_n);
  c_reset_llr_packet :
  cover property (@(posedge clk) rst_n && (llr_open || m_axis_llr_tvalid) ##1 !rst_n);
  c_reset_rllr_packet :
  cover property (@(posedge clk) rst_n && (rllr_open || m_axis_rllr_tvalid) ##1 !rst_n);
  c_reset_ext_packet :
  cover property (@(posedge clk) rst_n && (ext_open || s_axis_ext_tvalid) ##1 !rst_n);
  c_reset_apb_transfer :
  cover property (@(posedge clk) rst_n && s_apb_psel ##1 !rst_n);
  c_reset_irq_high :
  cover property (@(posedge clk) rst_n && irq ##1 !rst_n);

  // an access in the first cycle after a reset
  c_apb_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && s_apb_psel);
  c_ext_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && s_axis_ext_tvalid);
  c_adc_after_reset :
  cover property (@(posedge clk) !rst_n ##1 rst_n && read_gate && adc_valid);

  // corner cases of the requirements
  c_codeword_ends_in_three :
  cover property (@(posedge clk) disable iff (!rst_n) end_group && eq_count == 3'd3);
  c_codeword_ends_in_four :
  cover property (@(posedge clk) disable iff (!rst_n) end_group && eq_count == 3'd4);
  c_codeword_ends_in_five :
  cover property (@(posedge clk) disable iff (!rst_n) end_group && eq_count == 3'd5);
  c_alternate_mark :
  cover property (@(posedge clk) disable iff (!rst_n) evt_alternate);
  c_asperity_mid_sector :
  cover property (@(posedge clk) disable iff (!rst_n) evt_ta && gate_cycles > GATE_WAIT);
  c_gate_drop_mid_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) evt_abort);
  c_gate_drop_before_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) evt_abort_early);
  c_ext_stall_rllr_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
      ext_open && !s_axis_ext_tvalid && m_axis_rllr_tvalid && !m_axis_rllr_tready);
  c_ext_stall_both_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
      ext_open && !s_axis_ext_tvalid && m_axis_rllr_tvalid && !m_axis_rllr_tready &&
      m_axis_llr_tvalid && !m_axis_llr_tready);
  c_ext_waits_rllr_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axis_ext_tvalid && !s_axis_ext_tready && m_axis_rllr_tvalid && !m_axis_rllr_tready);

  // design-review cases
  c_r1_packet_closes_in_idle :
  cover property (@(posedge clk) disable iff (!rst_n) llr_close && idle_cycles > IDLE_WAIT);
  c_r2_packet_overflow_flag :
  cover property (@(posedge clk) disable iff (!rst_n) llr_close && m_axis_llr_tuser[TUSER_OVERFLOW]);
  c_r2_codeword_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) evt_llr_drop);
  c_r2_overflow_event :
  cover property (@(posedge clk) disable iff (!rst_n) evt_llr_overflow);
  c_r3_zone_change_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      sos_pulse && zone_seen && sos_zone != zone_before && llr_open);
  c_r4_eq_write_back_adapting :
  cover property (@(posedge clk) disable iff (!rst_n) wb_eq_valid && cfg_eq_adapt_taps);
  c_r5_r15_abort_on_packet :
  cover property (@(posedge clk) disable iff (!rst_n) llr_close && m_axis_llr_tuser[TUSER_ABORT]);
  c_r7_tracking_starts :
  cover property (@(posedge clk) disable iff (!rst_n) !tr_track && read_gate ##1 tr_track);
  c_r8_replay_with_line_backpressure :
  cover property (@(posedge clk) disable iff (!rst_n)
      rllr_open && m_axis_llr_tvalid && !m_axis_llr_tready && !m_axis_rllr_tready);
  c_r11_longest_codeword :
  cover property (@(posedge clk) disable iff (!rst_n)
      llr_close && cfg_codeword_length == CODEWORD_MAX && !m_axis_llr_tuser[TUSER_ABORT]);
  c_c1_write_back_after_failed_result :
  cover property (@(posedge clk) disable iff (!rst_n) wb_tr_valid && result_failed[wb_tr_seq]);
  c_n1_noise_sector_discarded :
  cover property (@(posedge clk) disable iff (!rst_n) evt_ns_discard);
  c_n2_read_back_held_off :
  cover property (@(posedge clk) disable iff (!rst_n) rb_valid && !rb_ready);
  c_n3_one_beat_noise_run :
  cover property (@(posedge clk) disable iff (!rst_n) ns_valid && ns_first && ns_last);
  c_r13_first_read :
  cover property (@(posedge clk) disable iff (!rst_n) sos_pulse && !zone_freq_learned[sos_zone]);
  c_r13_learned_frequency :
  cover property (@(posedge clk) disable iff (!rst_n) sos_pulse && zone_freq_learned[sos_zone]);

endmodule

bind wrc_top wrc_top_cover u_wrc_top_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .adc_valid          (adc_valid),
    .read_gate          (read_gate),
    .m_axis_llr_tvalid  (m_axis_llr_tvalid),
    .m_axis_llr_tready  (m_axis_llr_tready),
    .m_axis_llr_tlast   (m_axis_llr_tlast),
    .m_axis_llr_tuser   (m_axis_llr_tuser),
    .m_axis_rllr_tvalid (m_axis_rllr_tvalid),
    .m_axis_rllr_tready (m_axis_rllr_tready),
    .m_axis_rllr_tlast  (m_axis_rllr_tlast),
    .s_axis_ext_tvalid  (s_axis_ext_tvalid),
    .s_axis_ext_tready  (s_axis_ext_tready),
    .s_axis_ext_tlast   (s_axis_ext_tlast),
    .s_apb_psel         (s_apb_psel),
    .irq                (irq),
    .sos_pulse          (sos_pulse),
    .sos_zone           (sos_zone),
    .zone_freq_learned  (zone_freq_learned),
    .wb_eq_valid        (wb_eq_valid),
    .cfg_eq_adapt_taps  (cfg_eq_adapt_taps),
    .cfg_codeword_length(cfg_codeword_length),
    .tr_track           (tr_track[0]),
    .evt_ta             (evt_ta),
    .evt_alternate      (evt_alternate),
    .evt_abort          (evt_abort),
    .evt_abort_early    (evt_abort_early),
    .evt_llr_overflow   (evt_llr_overflow),
    .evt_llr_drop       (evt_llr_drop),
    .res_valid          (res_valid),
    .res_code           (res_code),
    .res_seq            (res_seq),
    .wb_tr_valid        (wb_tr_valid),
    .wb_tr_seq          (wb_tr_seq),
    .evt_ns_discard     (evt_ns_discard),
    .rb_valid           (rb_valid),
    .rb_ready           (rb_ready),
    .ns_valid           (ns_valid),
    .ns_first           (ns_first),
    .ns_last            (ns_last),
    .eq_valid           (eq_valid),
    .eq_count           (eq_count),
    .eq_sb              (eq_sb),
    .cfg_al_skip        (cfg_al_skip),
    .codeword_found     (u_framer.u_track.rec_create),
    .codeword_start     (u_framer.u_track.start_next),
    .codeword_length    (u_framer.u_track.length_next)
);
