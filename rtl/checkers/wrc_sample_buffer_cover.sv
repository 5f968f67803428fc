module wrc_sample_buffer_cover (
    input logic        clk,
    input logic        rst_n,
    input logic [ 5:0] slot_state,
    input logic [ 2:0] slot_locked,
    input logic [ 2:0] slot_reserved,
    input logic        evt_slot_lost,
    input logic [ 1:0] evt_not_replayable,
    input logic        lookup_refused,
    input logic [ 1:0] rd_valid,
    input logic [ 1:0] rd_ready,
    input logic [21:0] rd_word
);

  localparam int SLOTS = 3;
  localparam int WORD_W = 11;

  // states and moves of every slot, sampled slot by slot
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_slot with function sample (logic [1:0] sampled_state, logic [1:0] sampled_before);
    cp_state: coverpoint sampled_state {
      bins free = {2'd0};
      bins writing = {2'd1};
      bins ready = {2'd2};
      bins lost = {2'd3};
    }
    cp_move: coverpoint {sampled_before, sampled_state} {
      bins free_to_writing = {4'b0001};
      bins writing_to_ready = {4'b0110};
      bins writing_to_lost = {4'b0111};
      bins ready_to_writing = {4'b1001};
      bins ready_to_lost = {4'b1011};
      bins lost_to_writing = {4'b1101};
    }
  endgroup

  covergroup cg_slot_flags with function sample (
      logic [1:0] sampled_state, logic sampled_locked, logic sampled_reserved);
    cp_flags: coverpoint {sampled_state, sampled_locked, sampled_reserved} {
      bins ready_locked = {4'b1010};
      bins ready_reserved = {4'b1001};
      bins writing_reserved = {4'b0101};
      bins lost_locked = {4'b1110};
    }
  endgroup

  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  cg_slot       slots = new;
  cg_slot_flags slot_flags = new;

  logic [5:0] slot_state_before;
  always_ff @(posedge clk) begin
    slot_state_before <= slot_state;
    if (rst_n && $past(rst_n)) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slots.sample(slot_state[2*slot+:2], slot_state_before[2*slot+:2]);
        slot_flags.sample(slot_state[2*slot+:2], slot_locked[slot], slot_reserved[slot]);
      end
    end
  end

  // two slots held at once, one locked by a loading replay and one reserved by the next packet
  c_lock_and_reserve :
  cover property (@(posedge clk) disable iff (!rst_n)
      (slot_locked & slot_reserved) == 3'b000 && slot_locked != 3'b000 && slot_reserved != 3'b000);
  c_slot_lost_event :
  cover property (@(posedge clk) disable iff (!rst_n) evt_slot_lost);
  c_not_replayable_event :
  cover property (@(posedge clk) disable iff (!rst_n) evt_not_replayable != 2'b00);
  c_lookup_refused :
  cover property (@(posedge clk) disable iff (!rst_n) lookup_refused);
  c_reset_held_slot :
  cover property (@(posedge clk) rst_n && (slot_locked | slot_reserved) != 3'b000 ##1 !rst_n);
  c_reset_writing_slot :
  cover property (@(posedge clk)
      rst_n && (slot_state[1:0] == 2'd1 || slot_state[3:2] == 2'd1 || slot_state[5:4] == 2'd1) ##1 !rst_n);

  // a replay reads the word before codeword bit 0
  c_head_word_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      (rd_valid[0] && rd_ready[0] && rd_word[0+:WORD_W] == '0) ||
      (rd_valid[1] && rd_ready[1] && rd_word[WORD_W+:WORD_W] == '0));

endmodule

bind wrc_sample_buffer wrc_sample_buffer_cover u_wrc_sample_buffer_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .slot_state        (slot_state),
    .slot_locked       (slot_locked),
    .slot_reserved     (slot_reserved),
    .evt_slot_lost     (evt_slot_lost),
    .evt_not_replayable(evt_not_replayable),
    .lookup_refused    (lookup_refused),
    .rd_valid          (rd_valid),
    .rd_ready          (rd_ready),
    .rd_word           (rd_word)
);
