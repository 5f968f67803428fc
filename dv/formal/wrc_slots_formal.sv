module wrc_slots_formal (
    input logic        clk,
    input logic        sos_valid,
    input logic [ 7:0] sos_tag,
    input logic [15:0] sos_length,
    input logic        eos_valid,
    input logic        eos_abort,
    input logic        snap_valid,
    input logic        snap_ok,
    input logic [ 3:0] snap_set,
    input logic        overflow_valid,
    input logic [ 5:0] overflow_take,
    input logic        s_axis_ext_tvalid,
    input logic [31:0] s_axis_ext_tdata,
    input logic        s_axis_ext_tlast,
    input logic [15:0] s_axis_ext_tuser,
    input logic        replay_end,
    input logic [10:0] ring_base
);

  localparam logic [1:0] STATE_WRITING = 2'd1;
  localparam logic [1:0] STATE_READY = 2'd2;

  logic [1:0] boot = 2'd0;
  logic       rst_n;

  always_ff @(posedge clk) begin
    if (boot != 2'd2) boot <= boot + 2'd1;
  end
  assign rst_n = (boot == 2'd2);

  logic        lookup_valid;
  logic [ 7:0] lookup_tag;
  logic        lookup_hit;
  logic [ 1:0] lookup_slot;
  logic        lookup_refused;
  logic        reserve_clear;
  logic        lock_valid;
  logic [ 1:0] lock_slot;
  logic        unlock_valid;
  logic [ 5:0] slot_state;
  logic [ 2:0] slot_locked;
  logic [ 2:0] slot_reserved;
  logic [ 5:0] slot_age;
  logic [23:0] slot_tag;
  logic [47:0] slot_length;
  logic [11:0] slot_start;
  logic [11:0] slot_set;
  logic [ 1:0] write_slot;
  logic [ 2:0] slot_superseded;

  // the slot table sees a sector start a cycle after its framer word
  logic        take_valid = 1'b0;
  logic [ 7:0] take_tag = '0;
  logic [15:0] take_length = '0;

  always_ff @(posedge clk) begin
    take_valid  <= sos_valid;
    take_tag    <= sos_tag;
    take_length <= sos_length;
  end
  logic        replay_start;
  logic [ 1:0] replay_slot;
  logic [ 7:0] replay_tag;

  wrc_sample_buffer_slots u_slots (
      .clk               (clk),
      .rst_n             (rst_n),
      .sos_valid         (take_valid),
      .sos_tag           (take_tag),
      .sos_length        (take_length),
      .sos_start         (4'd0),
      .eos_valid         (eos_valid),
      .eos_abort         (eos_abort),
      .write_slot        (write_slot),
      .write_count       (),
      .ahead_valid       (sos_valid),
      .ahead_tag         (sos_tag),
      .snap_valid        (snap_valid),
      .snap_ok           (snap_ok),
      .snap_set          (snap_set),
      .pin_valid         (),
      .pin_set           (),
      .unpin_mask        (),
      .overflow_valid    (overflow_valid),
      .overflow_slot     (overflow_take[1:0]),
      .overflow_count    (overflow_take[5:2]),
      .lookup_valid      (lookup_valid),
      .lookup_tag        (lookup_tag),
      .lookup_hit        (lookup_hit),
      .lookup_slot       (lookup_slot),
      .lookup_refused    (lookup_refused),
      .reserve_clear     (reserve_clear),
      .lock_valid        (lock_valid),
      .lock_slot         (lock_slot),
      .unlock_valid      (unlock_valid),
      .slot_state        (slot_state),
      .slot_locked       (slot_locked),
      .slot_reserved     (slot_reserved),
      .slot_age          (slot_age),
      .slot_tag          (slot_tag),
      .slot_length       (slot_length),
      .slot_start        (slot_start),
      .slot_set          (slot_set),
      .slot_superseded   (slot_superseded),
      .evt_slot_lost     (),
      .evt_not_replayable()
  );

  wrc_ext_in u_ext_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_axis_ext_tvalid (s_axis_ext_tvalid),
      .s_axis_ext_tready (),
      .s_axis_ext_tdata  (s_axis_ext_tdata),
      .s_axis_ext_tkeep  (4'hf),
      .s_axis_ext_tlast  (s_axis_ext_tlast),
      .s_axis_ext_tuser  (s_axis_ext_tuser),
      .lookup_valid      (lookup_valid),
      .lookup_tag        (lookup_tag),
      .lookup_hit        (lookup_hit),
      .lookup_slot       (lookup_slot),
      .lookup_refused    (lookup_refused),
      .reserve_clear     (reserve_clear),
      .lock_valid        (lock_valid),
      .lock_slot         (lock_slot),
      .unlock_valid      (unlock_valid),
      .slot_state        (slot_state),
      .slot_length       (slot_length),
      .slot_superseded   (slot_superseded),
      .replay_start      (replay_start),
      .replay_slot       (replay_slot),
      .replay_tag        (replay_tag),
      .replay_end        (replay_end),
      .ring_base         (ring_base),
      .ring_rd_en        (1'b0),
      .ring_rd_entry     (6'd0),
      .ring_rd_data      (),
      .prior_entries     (),
      .prior_full        (),
      .prior_done        (),
      .prior_length_error(),
      .evt_ext_drop      (),
      .evt_ext_drop_tag  (),
      .evt_ext_length    (),
      .evt_ext_length_tag(),
      .evt_replay_start  (),
      .evt_replay_tag    ()
  );

  // the bank ends only the replay that loads
  wire loading = u_ext_in.loading_reg;
  always_comb begin
    assume (!replay_end || loading);
  end

  function automatic logic [1:0] state_of(input logic [1:0] slot);
    return slot_state[2*slot+:2];
  endfunction

  function automatic logic [7:0] tag_of(input logic [1:0] slot);
    return slot_tag[8*slot+:8];
  endfunction

  wire [2:0] held = slot_locked | slot_reserved;
  wire       reserve = lookup_valid && lookup_hit && !lookup_refused;

  always_comb begin
    if (rst_n) begin
      a_sector_not_held : assert (!take_valid || !held[write_slot]);
      a_sector_not_loading : assert (!take_valid || !loading || write_slot != replay_slot);
      a_slot_exists : assert (write_slot != 2'd3);
      a_reserve_live : assert (!reserve || state_of(lookup_slot) inside {STATE_WRITING, STATE_READY});
      a_reserve_tag : assert (!reserve || tag_of(lookup_slot) == lookup_tag);
      a_lock_ready : assert (!lock_valid || state_of(lock_slot) == STATE_READY);
      a_lock_tag : assert (!lock_valid || tag_of(lock_slot) == lookup_tag);
      a_lock_not_superseded : assert (!lock_valid || !slot_superseded[lock_slot]);
      a_lock_one : assert (!lock_valid || slot_locked == 3'b000 || unlock_valid);
      a_loading_locked : assert (!loading || slot_locked[replay_slot] || replay_end);
      a_locked_one : assert ((slot_locked & (slot_locked - 3'd1)) == 3'd0);
      a_reserved_one : assert ((slot_reserved & (slot_reserved - 3'd1)) == 3'd0);
      a_one_free : assert (held != 3'b111);
    end
  end

endmodule
