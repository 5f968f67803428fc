module wrc_regs_checker (
    input logic        clk,
    input logic        rst_n,
    input logic [11:0] s_apb_paddr,
    input logic        s_apb_psel,
    input logic        s_apb_penable,
    input logic        s_apb_pwrite,
    input logic [31:0] s_apb_pwdata,
    input logic [ 3:0] s_apb_pstrb,
    input logic        s_apb_pready,
    input logic        s_apb_pslverr,
    input logic        irq,
    input logic        sos_pulse,
    input logic [ 2:0] sos_seq,
    input logic        res_valid,
    input logic [ 2:0] res_seq,
    input logic [ 2:0] ns_apply_seq,
    input logic [26:0] irq_raw_reg,
    input logic [26:0] irq_mask_reg,
    input logic [ 3:0] copy,
    input logic [ 3:0] apply,
    input logic [ 3:0] decide,
    input logic [ 3:0] wb_enable,
    input logic [ 3:0] update_request,
    input logic [ 3:0] pending_reg,
    input logic [ 7:0] gen0,
    input logic [ 7:0] gen1,
    input logic [ 7:0] gen2,
    input logic [ 7:0] gen3,
    input logic        stage_write,
    input logic [ 1:0] stage_zone,
    input logic [ 1:0] apply_zone0,
    input logic [ 1:0] apply_zone1,
    input logic [ 1:0] apply_zone2,
    input logic [ 1:0] apply_zone3,
    input logic        live_changed0,
    input logic        live_changed1,
    input logic        live_changed2,
    input logic        live_changed3,
    input logic        staging_changed0,
    input logic        staging_changed1,
    input logic        staging_changed2,
    input logic        staging_changed3,
    input logic [ 3:0] ns_restart,
    input logic        ns_apply,
    input logic [ 1:0] ns_apply_zone,
    input logic [ 7:0] ns_records0,
    input logic [ 7:0] ns_records1,
    input logic [ 7:0] ns_records2,
    input logic [ 7:0] ns_records3,
    input logic [ 2:0] ns_epoch0,
    input logic [ 2:0] ns_epoch1,
    input logic [ 2:0] ns_epoch2,
    input logic [ 2:0] ns_epoch3
);

  // slave responses, registered, so low from the first edge of a reset
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_pready |-> (s_apb_psel && s_apb_penable))
  else $error("wrc_regs: pready outside an access phase");

  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_apb_pready)
  else $error("wrc_regs: pready high while in reset");

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pslverr |-> s_apb_pready)
  else $error("wrc_regs: pslverr without pready");

  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n |=> !irq)
  else $error("wrc_regs: irq high while in reset");

  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_raw_reg & irq_mask_reg))
  else $error("wrc_regs: irq differs from raw and mask");

  // master behaviour assumed by the slave
  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_apb_psel && !s_apb_penable) |=> (s_apb_psel && s_apb_penable))
  else $error("wrc_regs: setup phase not followed by an access phase");

  a_stable_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (s_apb_psel && !(s_apb_penable && s_apb_pready)) |=>
                   (!s_apb_penable || ($stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ))))
  else $error("wrc_regs: address or data changed during an access");

  a_controls_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_apb_psel, sos_pulse}))
  else $error("wrc_regs: unknown psel or sos_pulse");

  // zone banks
  logic [3:0][7:0] gen;
  logic [3:0][1:0] apply_zone;
  logic [3:0] live_changed;
  logic [3:0] staging_changed;
  logic [3:0] applied_to;

  assign gen = {gen3, gen2, gen1, gen0};
  assign apply_zone = {apply_zone3, apply_zone2, apply_zone1, apply_zone0};
  assign live_changed = {live_changed3, live_changed2, live_changed1, live_changed0};
  assign staging_changed = {staging_changed3, staging_changed2, staging_changed1, staging_changed0};

  logic [3:0][7:0] ns_records;
  logic [3:0][2:0] ns_epoch;

  assign ns_records = {ns_records3, ns_records2, ns_records1, ns_records0};
  assign ns_epoch = {ns_epoch3, ns_epoch2, ns_epoch1, ns_epoch0};

  always_comb begin
    applied_to = '0;
    for (int u = 0; u < 4; u++) if (apply[u]) applied_to[apply_zone[u]] = 1'b1;
  end

  a_copy_needs_start :
  assert property (@(posedge clk) disable iff (!rst_n) (|copy) |-> sos_pulse)
  else $error("wrc_regs: bank copy without a sector start");

  a_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(copy))
  else $error("wrc_regs: more than one bank copied");

  a_apply_decided :
  assert property (@(posedge clk) disable iff (!rst_n) ((apply & ~(decide & wb_enable)) == 0))
  else $error("wrc_regs: record applied without a decision or with write-back off");

  a_no_apply_over_copy :
  assert property (@(posedge clk) disable iff (!rst_n) ((applied_to & copy) == 0))
  else $error("wrc_regs: record applied in the cycle its bank was copied");

  // a start that finds its seq without a result leaves the row to two sectors, and no noise
  // record may land for that seq until the next start
  logic [7:0] seq_started;
  logic [7:0] seq_result;
  logic [7:0] seq_shared;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_started <= '0;
      seq_result  <= '0;
      seq_shared  <= '0;
    end else begin
      if (res_valid) seq_result[res_seq] <= 1'b1;
      if (sos_pulse) begin
        seq_started[sos_seq] <= 1'b1;
        seq_result[sos_seq]  <= 1'b0;
        seq_shared[sos_seq]  <= seq_started[sos_seq] && !seq_result[sos_seq] &&
            !(res_valid && (res_seq == sos_seq));
      end
    end
  end

  a_no_noise_record_on_shared_seq :
  assert property (@(posedge clk) disable iff (!rst_n) ns_apply |-> !seq_shared[ns_apply_seq])
  else $error("wrc_regs: noise record applied for a seq that a later sector start has taken");

  for (genvar z = 0; z < 4; z++) begin : g_zone
    a_live_changes_by_copy_or_record :
    assert property (@(posedge clk) disable iff (!rst_n)
                     live_changed[z] |-> (copy[z] || applied_to[z]))
    else $error("wrc_regs: live bank %0d changed without a copy or record", z);

    a_staging_changes_by_write :
    assert property (@(posedge clk) disable iff (!rst_n)
                     staging_changed[z] |-> (stage_write && (stage_zone == z)))
    else $error("wrc_regs: staging bank %0d changed without a write", z);

    // a change seen after a reset cycle can only be to the reset value, because a reset of one
    // cycle is already released when its change is seen
    a_generation_step :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        gen[z]
    ) |-> ($past(
        rst_n
    ) ? ((gen[z] == $past(
        gen[z]
    ) + 8'd1) && $past(
        copy[z]
    )) : (gen[z] == 8'd0)))
    else $error("wrc_regs: generation %0d changed without a copy", z);

    a_copy_clears_pending :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (copy[z] && !update_request[z]) |=> !pending_reg[z])
    else $error("wrc_regs: update bit %0d still pending after its copy", z);

    a_request_sets_pending :
    assert property (@(posedge clk) disable iff (!rst_n) update_request[z] |=> pending_reg[z])
    else $error("wrc_regs: update request %0d lost", z);

    a_noise_records_step :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        ns_records[z]
    ) |-> (($past(
        ns_restart[z]
    ) || !$past(
        rst_n
    )) ? (ns_records[z] == 8'd0) : ($past(
        ns_apply && (ns_apply_zone == z)
    ) && (ns_records[z] == $past(
        ns_records[z]
    ) + 8'd1))))
    else $error("wrc_regs: noise record count %0d changed without a restart or record", z);

    a_noise_epoch_step :
    assert property (@(posedge clk) disable iff (!rst_n) $changed(
        ns_epoch[z]
    ) |-> ($past(
        rst_n
    ) ? ($past(
        ns_restart[z]
    ) && (ns_epoch[z] == $past(
        ns_epoch[z]
    ) + 3'd1)) : (ns_epoch[z] == 3'd0)))
    else $error("wrc_regs: noise epoch %0d changed without a restart", z);

    a_noise_restart_only_on_copy :
    assert property (@(posedge clk) disable iff (!rst_n) ns_restart[z] |-> copy[z])
    else $error("wrc_regs: noise restart of zone %0d without a copy", z);
  end

endmodule

bind wrc_regs wrc_regs_checker u_regs_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_apb_paddr     (s_apb_paddr),
    .s_apb_psel      (s_apb_psel),
    .s_apb_penable   (s_apb_penable),
    .s_apb_pwrite    (s_apb_pwrite),
    .s_apb_pwdata    (s_apb_pwdata),
    .s_apb_pstrb     (s_apb_pstrb),
    .s_apb_pready    (s_apb_pready),
    .s_apb_pslverr   (s_apb_pslverr),
    .irq             (irq),
    .sos_pulse       (sos_pulse),
    .sos_seq         (sos_seq),
    .res_valid       (res_valid),
    .res_seq         (res_seq),
    .ns_apply_seq    (u_zones.hold_seq_reg[3]),
    .irq_raw_reg     (u_status.irq_raw_reg),
    .irq_mask_reg    (u_status.irq_mask_reg),
    .copy            (u_zones.copy),
    .apply           (u_zones.apply),
    .decide          (u_zones.decide),
    .wb_enable       (u_zones.wb_enable),
    .update_request  (u_zones.update_request),
    .pending_reg     (u_zones.pending_reg),
    .gen0            (u_zones.gen_reg[0]),
    .gen1            (u_zones.gen_reg[1]),
    .gen2            (u_zones.gen_reg[2]),
    .gen3            (u_zones.gen_reg[3]),
    .stage_write     (u_zones.stage_write),
    .stage_zone      (u_zones.stage_zone),
    .apply_zone0     (u_zones.apply_zone[0]),
    .apply_zone1     (u_zones.apply_zone[1]),
    .apply_zone2     (u_zones.apply_zone[2]),
    .apply_zone3     (u_zones.apply_zone[3]),
    .live_changed0   (u_zones.live_next[0] != u_zones.live_reg[0]),
    .live_changed1   (u_zones.live_next[1] != u_zones.live_reg[1]),
    .live_changed2   (u_zones.live_next[2] != u_zones.live_reg[2]),
    .live_changed3   (u_zones.live_next[3] != u_zones.live_reg[3]),
    .staging_changed0(u_zones.staging_next[0] != u_zones.staging_reg[0]),
    .staging_changed1(u_zones.staging_next[1] != u_zones.staging_reg[1]),
    .staging_changed2(u_zones.staging_next[2] != u_zones.staging_reg[2]),
    .staging_changed3(u_zones.staging_next[3] != u_zones.staging_reg[3]),
    .ns_restart      (u_zones.ns_restart),
    .ns_apply        (u_zones.apply[3]),
    .ns_apply_zone   (u_zones.apply_zone[3]),
    .ns_records0     (u_zones.ns_records_reg[0]),
    .ns_records1     (u_zones.ns_records_reg[1]),
    .ns_records2     (u_zones.ns_records_reg[2]),
    .ns_records3     (u_zones.ns_records_reg[3]),
    .ns_epoch0       (u_zones.ns_epoch_reg[0]),
    .ns_epoch1       (u_zones.ns_epoch_reg[1]),
    .ns_epoch2       (u_zones.ns_epoch_reg[2]),
    .ns_epoch3       (u_zones.ns_epoch_reg[3])
);
