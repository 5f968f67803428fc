module wrc_sample_buffer_checker (
    input logic       clk,
    input logic       rst_n,
    input logic [5:0] slot_state,
    input logic [2:0] slot_locked,
    input logic [2:0] slot_reserved,
    input logic [23:0] slot_tag,
    input logic       write_reg,
    input logic [1:0] rd_ready,
    input logic       rb_ready,
    input logic [1:0] rd_valid,
    input logic       lock_valid,
    input logic [1:0] lock_slot,
    input logic       sos,
    input logic [1:0] write_slot,
    input logic       lookup_valid,
    input logic [7:0] lookup_tag,
    input logic       lookup_hit,
    input logic [1:0] lookup_slot,
    input logic       lookup_refused
);

  localparam logic [1:0] STATE_FREE = 2'd0;
  localparam logic [1:0] STATE_WRITING = 2'd1;
  localparam logic [1:0] STATE_READY = 2'd2;

  function automatic logic live(input logic [1:0] state);
    return (state == STATE_WRITING) || (state == STATE_READY);
  endfunction

  logic [2:0] held;
  logic [1:0] held_count;
  logic [1:0] writing_count;
  assign held = slot_locked | slot_reserved;
  assign held_count = 2'(held[0]) + 2'(held[1]) + 2'(held[2]);
  assign writing_count = 2'(slot_state[1:0] == STATE_WRITING) + 2'(slot_state[3:2] == STATE_WRITING) +
      2'(slot_state[5:4] == STATE_WRITING);

  // slot states
  generate
    for (genvar slot = 0; slot < 3; slot++) begin : g_slot
      a_flag_on_free :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_state[2*slot+:2] == STATE_FREE |-> !held[slot])
      else $error("wrc_sample_buffer: free slot %0d is locked or reserved", slot);

      for (genvar other = slot + 1; other < 3; other++) begin : g_pair
        a_one_tag :
        assert property (@(posedge clk) disable iff (!rst_n)
            live(slot_state[2*slot+:2]) && live(slot_state[2*other+:2]) |->
            slot_tag[8*slot+:8] != slot_tag[8*other+:8])
        else $error("wrc_sample_buffer: slots %0d and %0d are replayable with one tag", slot, other);
      end
    end
  endgenerate

  a_one_locked :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_locked))
  else $error("wrc_sample_buffer: two slots locked");

  a_one_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(slot_reserved))
  else $error("wrc_sample_buffer: two slots reserved");

  a_two_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_count <= 2'd2)
  else $error("wrc_sample_buffer: every slot is held");

  a_one_writing :
  assert property (@(posedge clk) disable iff (!rst_n) writing_count <= 2'd1)
  else $error("wrc_sample_buffer: two slots being written");

  a_lock_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_valid |-> slot_state[2*lock_slot+:2] == STATE_READY)
  else $error("wrc_sample_buffer: lock of a slot that is not ready");

  // exclusive ownership, also proved in the slots formal wrapper
  a_sector_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) sos |-> write_slot != 2'd3 && !held[write_slot])
  else $error("wrc_sample_buffer: new sector given held slot %0d", write_slot);

  a_reserve_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_valid && lookup_hit && !lookup_refused |->
      live(slot_state[2*int'(lookup_slot)+:2]) && slot_tag[8*int'(lookup_slot)+:8] == lookup_tag)
  else $error("wrc_sample_buffer: reservation of slot %0d, not live with the tag", lookup_slot);

  a_lock_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lock_valid |-> slot_tag[8*int'(lock_slot)+:8] == lookup_tag)
  else $error("wrc_sample_buffer: lock of slot %0d with another tag", lock_slot);

  // port
  a_write_wins :
  assert property (@(posedge clk) disable iff (!rst_n) write_reg |-> rd_ready == 2'b00 && !rb_ready)
  else $error("wrc_sample_buffer: read granted in a write cycle");

  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({rd_ready, rb_ready}))
  else $error("wrc_sample_buffer: two reads granted");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_ready & ~rd_valid) == 2'b00)
  else $error("wrc_sample_buffer: grant without a request");

  a_stream_served :
  assert property (@(posedge clk) disable iff (!rst_n) |rd_valid && !write_reg |-> |rd_ready)
  else $error("wrc_sample_buffer: stream request left waiting in a free cycle");

endmodule

bind wrc_sample_buffer wrc_sample_buffer_checker u_wrc_sample_buffer_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .slot_state   (slot_state),
    .slot_locked  (slot_locked),
    .slot_reserved(slot_reserved),
    .slot_tag     (slot_tag),
    .write_reg    (write_reg),
    .rd_ready     (rd_ready),
    .rb_ready     (rb_ready),
    .rd_valid     (rd_valid),
    .lock_valid   (lock_valid),
    .lock_slot    (lock_slot),
    .sos          (word_sos),
    .write_slot   (write_slot),
    .lookup_valid (lookup_valid),
    .lookup_tag   (lookup_tag),
    .lookup_hit   (lookup_hit),
    .lookup_slot  (lookup_slot),
    .lookup_refused(lookup_refused)
);
