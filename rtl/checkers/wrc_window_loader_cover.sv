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

  logic gate_fall;
  assign gate_fall = in_valid && in_sb[SB_EOS] && in_sb[SB_ABORT];

  // read gate falls with windows open
  c_gate_fall_in_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) gate_fall && slot_valid == 2'b11);
  c_gate_fall_in_window :
  cover property (@(posedge clk) disable iff (!rst_n) gate_fall && ^slot_valid);
  c_gate_fall_after_codeword :
  cover property (@(posedge clk) disable iff (!rst_n) gate_fall && !in_sb[SB_CWE] && slot_valid == 2'b00);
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
