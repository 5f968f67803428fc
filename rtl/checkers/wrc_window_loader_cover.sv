module wrc_window_loader_cover (
    input logic        clk,
    input logic        rst_n,
    input logic        in_valid,
    input logic [21:0] in_sb,
    input logic [ 1:0] slot_valid,
    input logic [ 1:0] slot_end,
    input logic [ 1:0] slot_abort,
    input logic [ 1:0] slot_cancel
);

  localparam int SB_EOS = 1;
  localparam int SB_CWE = 4;
  localparam int SB_ABORT = 6;

  localparam logic [4:0] TAIL_WORDS = 5'd16;

  logic gate_fall;
  assign gate_fall = in_valid && in_sb[SB_EOS] && in_sb[SB_ABORT];

  // words since the codeword's last word, to find a gate fall inside the last window's tail
  logic [4:0] after_codeword;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_codeword <= 5'h1f;
    end else if (in_valid) begin
      after_codeword <= in_sb[SB_CWE] ? 5'd0 : after_codeword + 5'(after_codeword != 5'h1f);
    end
  end

  // read gate falls with windows open
  c_gate_fall_in_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) gate_fall && slot_valid == 2'b11);
  c_gate_fall_in_window :
  cover property (@(posedge clk) disable iff (!rst_n) gate_fall && ^slot_valid);
  c_gate_fall_in_tail :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_sb[SB_EOS] && !in_sb[SB_CWE] && after_codeword < TAIL_WORDS);
  c_both_windows_end :
  cover property (@(posedge clk) disable iff (!rst_n) slot_end == 2'b11);
  c_both_windows_abort :
  cover property (@(posedge clk) disable iff (!rst_n) slot_abort == 2'b11);
  c_window_cancelled :
  cover property (@(posedge clk) disable iff (!rst_n) slot_cancel != 2'b00);

endmodule

bind wrc_window_loader wrc_window_loader_cover u_wrc_window_loader_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid_reg),
    .in_sb      (in_sb_reg),
    .slot_valid (slot_valid_reg),
    .slot_end   (slot_end),
    .slot_abort (slot_abort),
    .slot_cancel(slot_cancel)
);
