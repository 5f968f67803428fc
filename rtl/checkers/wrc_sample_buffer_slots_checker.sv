module wrc_sample_buffer_slots_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        sos_valid,
    input logic [ 7:0] sos_tag,
    input logic        eos_valid,
    input logic [ 1:0] alloc_slot,
    input logic [ 5:0] slot_state,
    input logic [23:0] slot_tag,
    input logic [11:0] slot_count,
    input logic [ 2:0] ahead_match,
    input logic [ 2:0] slot_superseded,
    input logic        lock_valid,
    input logic [ 1:0] lock_slot,
    input logic        overflow_valid,
    input logic [ 1:0] overflow_slot,
    input logic [ 3:0] overflow_count
);

  localparam logic [1:0] STATE_WRITING = 2'd1;
  localparam logic [1:0] STATE_READY = 2'd2;
  localparam logic [1:0] STATE_LOST = 2'd3;

  function automatic logic live(input logic [1:0] state);
    return (state == STATE_WRITING) || (state == STATE_READY);
  endfunction

  a_lock_not_superseded :
  assert property (@(posedge clk) disable iff (!rst_n) lock_valid |-> !slot_superseded[lock_slot])
  else $error("wrc_sample_buffer_slots: lock of slot %0d as a new sector supersedes it", lock_slot);

  generate
    for (genvar slot = 0; slot < 3; slot++) begin : g_slot
      // the compare made on the framer stream a cycle ahead, against the tags at the take
      a_ahead_match :
      assert property (@(posedge clk) disable iff (!rst_n)
          sos_valid |-> ahead_match[slot] == (slot_tag[8*slot+:8] == sos_tag))
      else $error("wrc_sample_buffer_slots: look-ahead tag compare of slot %0d is stale", slot);

      a_superseded_lost :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_superseded[slot] |=> slot_state[2*slot+:2] == STATE_LOST)
      else $error("wrc_sample_buffer_slots: superseded slot %0d is still replayable", slot);

      a_overflow_owner :
      assert property (@(posedge clk) disable iff (!rst_n)
          overflow_valid && overflow_slot == slot && slot_count[4*slot+:4] == overflow_count && live(slot_state[2*slot+:2]) && !(sos_valid && alloc_slot == slot) |=>
          slot_state[2*slot+:2] == STATE_LOST)
      else $error("wrc_sample_buffer_slots: overflow of the sector in slot %0d left it replayable", slot);

      // a later take of the slot is never hit by the overflow of an earlier sector
      a_overflow_other :
      assert property (@(posedge clk) disable iff (!rst_n)
          overflow_valid && !(overflow_slot == slot && slot_count[4*slot+:4] == overflow_count) && !sos_valid && !eos_valid |=>
          slot_state[2*slot+:2] == $past(slot_state[2*slot+:2]))
      else $error("wrc_sample_buffer_slots: overflow of another take changed slot %0d", slot);
    end
  endgenerate

endmodule

bind wrc_sample_buffer_slots wrc_sample_buffer_slots_checker u_wrc_sample_buffer_slots_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .sos_valid      (sos_valid),
    .sos_tag        (sos_tag),
    .eos_valid      (eos_valid),
    .alloc_slot     (alloc_slot),
    .slot_state     (slot_state),
    .slot_tag       (slot_tag),
    .slot_count     ({count_reg[2], count_reg[1], count_reg[0]}),
    .ahead_match    (ahead_match_reg),
    .slot_superseded(slot_superseded),
    .lock_valid     (lock_valid),
    .lock_slot      (lock_slot),
    .overflow_valid (overflow_valid),
    .overflow_slot  (overflow_slot),
    .overflow_count (overflow_count)
);
