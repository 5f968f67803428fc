module wrc_window_loader_checker (
    input logic clk,
    input logic rst_n,
    input logic word_valid,
    input logic word_sos,
    input logic in_sector,
    input logic open_due,
    input logic target_valid,
    input logic [1:0] slot_open,
    input logic [1:0] slot_valid
);

  // rule 1, a line window always finds an input half
  a_target_for_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_due |-> target_valid)
  else $error("wrc_window_loader: no engine half for a line window");

  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n) !(slot_open[0] && slot_open[1]))
  else $error("wrc_window_loader: two windows opened in one cycle");

  a_sos_between_sectors :
  assert property (@(posedge clk) disable iff (!rst_n) word_valid && word_sos |-> !in_sector)
  else $error("wrc_window_loader: sector start inside a sector");

  a_slot_free_for_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_due |-> !(slot_valid[0] && slot_valid[1]))
  else $error("wrc_window_loader: no free slot for a window");

endmodule

bind wrc_window_loader wrc_window_loader_checker u_wrc_window_loader_checker (
    .clk(clk),
    .rst_n(rst_n),
    .word_valid(in_valid_reg),
    .word_sos(word_sos),
    .in_sector(active_reg),
    .open_due    (in_valid_reg & active_reg & keep_reg & !word_sos & (word_index == open_word_reg) &
                  next_needed_reg & ((window_reg == 7'd0) | !word_eos)),
    .target_valid(target_valid),
    .slot_open(slot_open),
    .slot_valid(slot_valid_reg)
);
