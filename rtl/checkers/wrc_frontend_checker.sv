module wrc_frontend_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        s1_valid,
    input logic        fe_valid,
    input logic [31:0] fe_data,
    input logic [ 3:0] fe_erase,
    input logic [21:0] fe_sb,
    input logic        fe_afe_step,
    input logic [ 6:0] afe_vga_code,
    input logic [ 6:0] afe_offset_code,
    input logic        sos_pulse,
    input logic [ 2:0] sos_seq,
    input logic        commit,
    input logic [ 2:0] commit_seq,
    input logic        wb_valid,
    input logic [ 2:0] wb_seq
);

  // only some of the shared definitions are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "wrc_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int unsigned LATENCY = 12;
  // afe latency and pipeline from a code to the word it marks
  localparam int unsigned STEP_DELAY = 21;

  logic                      fe_open;
  logic                      seq_seen;
  logic        [        2:0] last_sos_seq;
  logic                      committed;
  logic        [        2:0] last_commit_seq;
  logic        [        3:0] since_reset;
  logic        [LATENCY-1:0] valid_history;
  logic        [        6:0] vga_history     [STEP_DELAY+1];
  logic signed [        6:0] offset_history  [STEP_DELAY+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fe_open         <= 1'b0;
      seq_seen        <= 1'b0;
      last_sos_seq    <= '0;
      committed       <= 1'b0;
      last_commit_seq <= '0;
      since_reset     <= '0;
      valid_history   <= '0;
      for (int unsigned k = 0; k <= STEP_DELAY; k++) begin
        vga_history[k]    <= 7'd64;
        offset_history[k] <= 7'd0;
      end
    end else begin
      if (fe_valid && fe_sb[WRC_SB_SOS]) fe_open <= 1'b1;
      else if (fe_valid && fe_sb[WRC_SB_EOS]) fe_open <= 1'b0;
      if (sos_pulse) begin
        seq_seen     <= 1'b1;
        last_sos_seq <= sos_seq;
      end
      if (commit) begin
        committed       <= 1'b1;
        last_commit_seq <= commit_seq;
      end
      if (since_reset != 4'hf) since_reset <= since_reset + 1'b1;
      valid_history  <= {valid_history[LATENCY-2:0], s1_valid};
      vga_history[0]    <= afe_vga_code;
      offset_history[0] <= $signed(afe_offset_code);
      for (int unsigned k = 1; k <= STEP_DELAY; k++) begin
        vga_history[k]    <= vga_history[k-1];
        offset_history[k] <= offset_history[k-1];
      end
    end
  end

  // sector markers
  a_markers_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_valid |-> !(fe_sb[WRC_SB_SOS] && fe_sb[WRC_SB_EOS]))
  else $error("wrc_frontend: SOS and EOS on one word");

  a_sos_after_eos :
  assert property (@(posedge clk) disable iff (!rst_n) (fe_valid && fe_sb[WRC_SB_SOS]) |-> !fe_open)
  else $error("wrc_frontend: SOS while a sector is open");

  a_eos_after_sos :
  assert property (@(posedge clk) disable iff (!rst_n) (fe_valid && fe_sb[WRC_SB_EOS]) |-> fe_open)
  else $error("wrc_frontend: EOS without an open sector");

  // erased words leave as zeros
  a_erase_whole_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_valid |-> (fe_erase == 4'h0 || fe_erase == 4'hf))
  else $error("wrc_frontend: partly erased word");

  a_erased_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fe_valid && fe_erase != 4'h0) |-> fe_data == 32'h0)
  else $error("wrc_frontend: erased word with data");

  // fixed latency, no stall
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (32'(since_reset) > LATENCY) |-> fe_valid == valid_history[LATENCY-1])
  else $error("wrc_frontend: output valid does not follow the input stage");

  // code step marker
  a_afe_step_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !fe_valid |-> !fe_afe_step)
  else $error("wrc_frontend: code step marker without a word");

  a_afe_step_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_valid |-> fe_afe_step == ((vga_history[STEP_DELAY-1] != vga_history[STEP_DELAY]) ||
                                   (offset_history[STEP_DELAY-1] != offset_history[STEP_DELAY])))
  else
    $error(
        "wrc_frontend: code step marker %0d, vga codes %0d then %0d, offset codes %0d then %0d",
        fe_afe_step,
        vga_history[STEP_DELAY],
        vga_history[STEP_DELAY-1],
        offset_history[STEP_DELAY],
        offset_history[STEP_DELAY-1]
    );

  // sequence numbers and write-back
  a_seq_increments :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sos_pulse && seq_seen) |-> sos_seq == last_sos_seq + 3'd1)
  else $error("wrc_frontend: SEQ %0d after %0d", sos_seq, last_sos_seq);

  a_first_seq_zero :
  assert property (@(posedge clk) disable iff (!rst_n) (sos_pulse && !seq_seen) |-> sos_seq == 3'd0)
  else $error("wrc_frontend: first SEQ after reset is %0d", sos_seq);

  a_wb_single :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |=> !wb_valid)
  else $error("wrc_frontend: write-back longer than one cycle");

  a_wb_seq :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid |-> (committed && wb_seq == last_commit_seq))
  else $error("wrc_frontend: write-back SEQ %0d, sector %0d", wb_seq, last_commit_seq);

  a_codes_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {afe_vga_code, afe_offset_code, fe_valid, fe_afe_step, wb_valid, sos_pulse}
  ))
  else $error("wrc_frontend: unknown code or control output");

endmodule

bind wrc_frontend wrc_frontend_checker u_frontend_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .s1_valid       (s1_valid_reg),
    .fe_valid       (fe_valid),
    .fe_data        (fe_data),
    .fe_erase       (fe_erase),
    .fe_sb          (fe_sb),
    .fe_afe_step    (fe_afe_step),
    .afe_vga_code   (afe_vga_code),
    .afe_offset_code(afe_offset_code),
    .sos_pulse      (sos_pulse),
    .sos_seq        (sos_seq),
    .commit         (commit),
    .commit_seq     (commit_seq),
    .wb_valid       (wb_valid),
    .wb_seq         (wb_seq)
);
