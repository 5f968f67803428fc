`timescale 1ns / 1ps

// sample buffer against a slot model and a sample store of its own
module tb_sample_buffer;

  localparam int SLOTS = 3;
  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] WRITING = 2'd1;
  localparam logic [1:0] READY = 2'd2;
  localparam logic [1:0] LOST = 2'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic         fr_valid = 1'b0;
  logic [ 31:0] fr_data = '0;
  logic [ 21:0] fr_sb = '0;
  logic [ 35:0] fr_desc = '0;
  logic         snap_valid = 1'b0;
  logic         snap_ok = 1'b0;
  logic [  3:0] snap_set = '0;
  logic         pin_valid;
  logic [  3:0] pin_set;
  logic [ 15:0] unpin_mask;
  logic         overflow_valid = 1'b0;
  logic [  5:0] overflow_take = '0;
  logic         lookup_valid = 1'b0;
  logic [  7:0] lookup_tag = '0;
  logic         lookup_hit;
  logic [  1:0] lookup_slot;
  logic         lookup_refused;
  logic         reserve_clear = 1'b0;
  logic         lock_valid = 1'b0;
  logic [  1:0] lock_slot = '0;
  logic         unlock_valid = 1'b0;
  logic [  5:0] slot_state;
  logic [  2:0] slot_locked;
  logic [  2:0] slot_reserved;
  logic [  5:0] slot_age;
  logic [ 23:0] slot_tag;
  logic [ 47:0] slot_length;
  logic [ 11:0] slot_start;
  logic [ 11:0] slot_set;
  logic [  2:0] slot_superseded;
  logic [  1:0] rd_valid;
  logic [  3:0] rd_slot;
  logic [ 21:0] rd_word;

  // one driver per stream, so the two never write one vector
  logic         req_valid[2] = '{1'b0, 1'b0};
  logic [  1:0] req_slot[2] = '{2'd0, 2'd0};
  logic [ 10:0] req_word[2] = '{11'd0, 11'd0};
  assign rd_valid = {req_valid[1], req_valid[0]};
  assign rd_slot = {req_slot[1], req_slot[0]};
  assign rd_word = {req_word[1], req_word[0]};
  logic [  1:0] rd_ready;
  logic [  1:0] rd_data_valid;
  logic [255:0] rd_data;
  logic         rb_valid = 1'b0;
  logic         rb_ready;
  logic [  1:0] rb_slot = '0;
  logic [ 10:0] rb_word = '0;
  logic         rb_data_valid;
  logic [255:0] rb_data;
  logic [  1:0] wr_slot;
  logic [  5:0] wr_take;
  logic         evt_slot_lost;
  logic [  1:0] evt_not_replayable;

  wrc_sample_buffer dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .fr_valid          (fr_valid),
      .fr_data           (fr_data),
      .fr_sb             (fr_sb),
      .fr_desc           (fr_desc),
      .snap_valid        (snap_valid),
      .snap_ok           (snap_ok),
      .snap_set          (snap_set),
      .pin_valid         (pin_valid),
      .pin_set           (pin_set),
      .unpin_mask        (unpin_mask),
      .overflow_valid    (overflow_valid),
      .overflow_take     (overflow_take),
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
      .rd_valid          (rd_valid),
      .rd_slot           (rd_slot),
      .rd_word           (rd_word),
      .rd_ready          (rd_ready),
      .rd_data_valid     (rd_data_valid),
      .rd_data           (rd_data),
      .rb_valid          (rb_valid),
      .rb_ready          (rb_ready),
      .rb_slot           (rb_slot),
      .rb_word           (rb_word),
      .rb_data_valid     (rb_data_valid),
      .rb_data           (rb_data),
      .wr_slot           (wr_slot),
      .wr_take           (wr_take),
      .evt_slot_lost     (evt_slot_lost),
      .evt_not_replayable(evt_not_replayable)
  );

  // model of the slot table, written from the interface specification
  logic [1:0] m_state[SLOTS];
  logic       m_locked[SLOTS];
  logic       m_reserved[SLOTS];
  int         m_order[SLOTS];  // allocation sequence, -1 while free
  int         m_sequence;
  int         recent_takes[$];  // slot + 4 * sequence of the last takes
  int         overflow_sequence = -1;
  logic [7:0] m_tag[SLOTS];
  int         m_length[SLOTS];
  logic [3:0] m_start[SLOTS];
  logic       m_has_set[SLOTS];
  logic [3:0] m_set[SLOTS];
  int         m_write_slot;
  logic [255:0] m_words[SLOTS][1155];
  int         m_last_word[SLOTS];
  int         errors = 0;
  int         checks = 0;
  int         sectors_done = 0;
  int         reads_done = 0;
  int         same_cycle_lookups = 0;
  int         same_cycle_overflows = 0;
  int         overflows_ignored = 0;

  function automatic logic live(input int slot);
    return (m_state[slot] == WRITING) || (m_state[slot] == READY);
  endfunction

  // the slot a new sector takes
  function automatic int choose_slot();
    int best = -1;
    for (int slot = 0; slot < SLOTS; slot++) if (m_state[slot] == FREE) return slot;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (m_locked[slot] || m_reserved[slot]) continue;
      if (best < 0 || m_order[slot] < m_order[best]) best = slot;
    end
    return best;
  endfunction

  function automatic logic [1:0] age_of(input int slot);
    int newer = 0;
    if (m_state[slot] == FREE) return 2'd0;
    for (int other = 0; other < SLOTS; other++)
      if (other != slot && m_state[other] != FREE && m_order[other] > m_order[slot]) newer++;
    return 2'(newer);
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, what);
  endtask

  // events seen by the model, applied at the edge where the dut applies them
  typedef struct {
    logic sos;
    logic eos;
    logic abort;
    logic [7:0] tag;
    int length;
    logic [3:0] start;
    int index;
    logic [31:0] data;
  } word_t;

  word_t in_word;
  logic in_valid = 1'b0;
  int fr_index = 0;
  int expected_lost;
  int expected_nr;
  logic [15:0] expected_unpin;
  logic expected_pin_now;
  logic expected_pin_next;
  logic [3:0] expected_pin_set_next;
  logic [3:0] expected_pin_set_now;

  // held-before views for pins
  function automatic logic pinned(input int slot);
    return m_has_set[slot] && (m_locked[slot] || m_state[slot] != LOST);
  endfunction

  always @(posedge clk) begin
    logic was_pinned[SLOTS];
    logic [1:0] old_state[SLOTS];
    int chosen;
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        m_state[slot] = FREE;
        m_locked[slot] = 1'b0;
        m_reserved[slot] = 1'b0;
        m_order[slot] = -1;
        m_tag[slot] = '0;
        m_has_set[slot] = 1'b0;
        m_set[slot] = '0;
      end
      m_sequence = 0;
      m_write_slot = 0;
      recent_takes.delete();
      expected_pin_now = 1'b0;
      expected_pin_next = 1'b0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        was_pinned[slot] = pinned(slot);
        old_state[slot] = m_state[slot];
      end
      expected_lost = 0;
      expected_unpin = '0;
      expected_pin_now = expected_pin_next;
      expected_pin_set_now = expected_pin_set_next;
      expected_pin_next = 1'b0;

      // lookup against the table before this edge
      if (lookup_valid) begin
        int hit;
        logic refused;
        hit = -1;
        for (int slot = 0; slot < SLOTS; slot++) if (live(slot) && m_tag[slot] == lookup_tag) hit = slot;
        chosen = (in_valid && in_word.sos) ? choose_slot() : -1;
        // the sector start wins, also over a lookup that finds no slot
        refused = (chosen >= 0) && ((hit >= 0 && chosen == hit) || in_word.tag == lookup_tag);
        if (chosen >= 0 && in_word.tag == lookup_tag) same_cycle_lookups++;
        checks++;
        if (lookup_hit !== (hit >= 0) || (hit >= 0 && lookup_slot !== 2'(hit)) ||
            lookup_refused !== refused)
          fail($sformatf("lookup %0d: hit %0d slot %0d refused %0d, expected %0d %0d %0d (states %0d %0d %0d tags %0d %0d %0d, dut %h %h)",
                         lookup_tag, lookup_hit, lookup_slot, lookup_refused, hit >= 0, hit, refused,
                         m_state[0], m_state[1], m_state[2], m_tag[0], m_tag[1], m_tag[2], slot_state, slot_tag));
        if (hit >= 0 && !refused) m_reserved[hit] = 1'b1;
      end

      // sector start
      if (in_valid && in_word.sos) begin
        chosen = choose_slot();
        if (chosen < 0) fail("no slot for a new sector");
        else begin
          automatic logic [2:0] superseded = 3'b000;
          expected_lost += 0;
          for (int slot = 0; slot < SLOTS; slot++)
            if (slot != chosen && live(slot) && m_tag[slot] == in_word.tag) begin
              m_state[slot] = LOST;
              superseded[slot] = 1'b1;
            end
          checks++;
          if (slot_superseded !== superseded)
            fail($sformatf("superseded slots %b, expected %b", slot_superseded, superseded));
          if (wr_take !== {4'(m_sequence), 2'(chosen)})
            fail($sformatf("take %h of the new sector, expected slot %0d sequence %0d", wr_take, chosen,
                           m_sequence));
          recent_takes.push_back(chosen + 4 * m_sequence);
          if (recent_takes.size() > 8) void'(recent_takes.pop_front());
          if (m_state[chosen] == READY) expected_lost = 1;
          if (was_pinned[chosen]) expected_unpin[m_set[chosen]] = 1'b1;
          m_state[chosen] = WRITING;
          m_order[chosen] = m_sequence++;
          m_tag[chosen] = in_word.tag;
          m_length[chosen] = in_word.length;
          m_start[chosen] = in_word.start;
          m_has_set[chosen] = 1'b0;
          m_write_slot = chosen;
          for (int w = 0; w < 1155; w++) m_words[chosen][w] = {32{8'h80}};
          m_last_word[chosen] = 0;
        end
      end
      if (!(in_valid && in_word.sos) && slot_superseded !== 3'b000)
        fail($sformatf("superseded slots %b without a sector start", slot_superseded));
      if (in_valid) begin
        m_words[m_write_slot][in_word.index/8][(in_word.index%8)*32+:32] = in_word.data;
        m_last_word[m_write_slot] = in_word.index / 8;
      end
      if (snap_valid) begin
        m_has_set[m_write_slot] = snap_ok;
        if (snap_ok) begin
          m_set[m_write_slot] = snap_set;
          expected_pin_next = 1'b1;
          expected_pin_set_next = snap_set;
        end
      end
      if (in_valid && in_word.eos && m_state[m_write_slot] == WRITING)
        m_state[m_write_slot] = (in_word.abort || !m_has_set[m_write_slot]) ? LOST : READY;
      // an overflow hits the slot only while it holds the sector of that take
      if (overflow_valid) begin
        automatic int slot = int'(overflow_take[1:0]);
        if (slot < SLOTS && live(slot) && m_order[slot] == overflow_sequence) m_state[slot] = LOST;
        else if (slot < SLOTS && live(slot)) overflows_ignored++;
      end
      if (reserve_clear) for (int slot = 0; slot < SLOTS; slot++) m_reserved[slot] = 1'b0;
      if (unlock_valid) for (int slot = 0; slot < SLOTS; slot++) m_locked[slot] = 1'b0;
      if (lock_valid) begin
        m_locked[lock_slot] = 1'b1;
        m_reserved[lock_slot] = 1'b0;
      end
      expected_nr = 0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (m_state[slot] == LOST && old_state[slot] != LOST) expected_nr++;
        if (was_pinned[slot] && !pinned(slot)) expected_unpin[m_set[slot]] = 1'b1;
      end

      // events of this edge, seen by the dut as combinational outputs before it
      checks++;
      if (evt_slot_lost !== (expected_lost != 0)) fail("SLOT_LOST event");
      if (evt_not_replayable !== 2'(expected_nr)) fail($sformatf("NOT_REPLAYABLE count %0d, expected %0d",
                                                                  evt_not_replayable, expected_nr));
      if (unpin_mask !== expected_unpin) fail($sformatf("unpin mask %h, expected %h", unpin_mask, expected_unpin));
      if (pin_valid !== expected_pin_now || (pin_valid && pin_set !== expected_pin_set_now))
        fail("pin of the sector's table set");
    end
    in_valid <= fr_valid;
    in_word.sos <= fr_sb[0];
    in_word.eos <= fr_sb[1];
    in_word.abort <= fr_sb[6];
    in_word.tag <= fr_sb[21:14];
    in_word.length <= fr_desc[31:16];
    in_word.start <= fr_desc[35:32];
    in_word.index <= fr_index;
    in_word.data <= fr_data;
  end

  // table view after every edge
  always @(negedge clk) begin
    if (rst_n) begin
      checks++;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_state[2*slot+:2] !== m_state[slot]) fail($sformatf("slot %0d state %0d, expected %0d", slot, slot_state[2*slot+:2], m_state[slot]));
        if (slot_locked[slot] !== m_locked[slot] || slot_reserved[slot] !== m_reserved[slot])
          fail($sformatf("slot %0d flags", slot));
        if (slot_age[2*slot+:2] !== age_of(slot)) fail($sformatf("slot %0d age %0d, expected %0d", slot, slot_age[2*slot+:2], age_of(slot)));
        if (m_state[slot] != FREE) begin
          if (slot_tag[8*slot+:8] !== m_tag[slot] || slot_length[16*slot+:16] !== 16'(m_length[slot]) ||
              slot_start[4*slot+:4] !== m_start[slot])
            fail($sformatf("slot %0d fields", slot));
          if (m_has_set[slot] && slot_set[4*slot+:4] !== m_set[slot]) fail($sformatf("slot %0d set", slot));
        end
      end
    end
  end

  // sector driver
  int seed;
  logic [7:0] recent_tags[$];

  task automatic send_sector(input logic [7:0] tag, input int length, input int abort_bit,
                             input logic set_ok);
    int last_bit = (abort_bit >= 0) ? abort_bit : length + 63;
    int words = 9 + last_bit / 4;
    logic [3:0] start = 4'($urandom);
    if ($test$plusargs("verbose"))
      $display("%0t sector tag %0d length %0d abort %0d words %0d", $time, tag, length, abort_bit, words);
    for (int k = 0; k < words; k++) begin
      logic [31:0] data;
      for (int lane = 0; lane < 4; lane++) begin
        int bit_index = 4 * k - 32 + lane;
        logic [7:0] sample = 8'($urandom_range(0, 255));
        if (bit_index > last_bit) sample = 8'h80;
        data[8*lane+:8] = sample;
      end
      fr_valid <= 1'b1;
      fr_data <= data;
      fr_sb <= '0;
      fr_sb[0] <= (k == 0);
      fr_sb[1] <= (k == words - 1);
      fr_sb[6] <= (k == words - 1) && (abort_bit >= 0);
      fr_sb[21:14] <= tag;
      fr_desc <= {start, 16'(length), 16'h0};
      fr_index <= k;
      if (k == 0) begin
        fork
          begin
            repeat (3) @(posedge clk);
            snap_valid <= 1'b1;
            snap_ok <= set_ok;
            snap_set <= 4'($urandom);
            @(posedge clk);
            snap_valid <= 1'b0;
          end
        join_none
      end
      @(posedge clk);
      if ($urandom_range(0, 3) == 0) begin
        fr_valid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
    end
    fr_valid <= 1'b0;
    recent_tags.push_back(tag);
    if (recent_tags.size() > 6) void'(recent_tags.pop_front());
    sectors_done++;
    if ($test$plusargs("verbose")) $display("%0t sector %0d done", $time, sectors_done);
  endtask

  // replay reads of every written word of each slot, on both streams
  task automatic read_slot(input int stream, input int slot);
    int last = m_last_word[slot];
    logic [255:0] expected[$];
    if (m_state[slot] == FREE || m_state[slot] == WRITING) return;
    if ($test$plusargs("verbose")) $display("%0t read slot %0d stream %0d words %0d", $time, slot, stream, last + 1);
    for (int w = 0; w <= last; w++) begin
      req_valid[stream] <= 1'b1;
      req_slot[stream] <= 2'(slot);
      req_word[stream] <= 11'(w);
      expected.push_back(m_words[slot][w]);
      forever begin
        @(negedge clk);
        if (rd_ready[stream]) break;
      end
      @(posedge clk);
      req_valid[stream] <= 1'b0;
      fork
        begin
          logic [255:0] want;
          want = expected.pop_front();
          @(posedge clk);
          @(negedge clk);
          checks++;
          if (!rd_data_valid[stream]) fail("read data not two cycles after the grant");
          else if (rd_data !== want) fail($sformatf("slot %0d word %0d read back wrong", slot, w));
          reads_done++;
        end
      join_none
      repeat ($urandom_range(0, 2)) @(posedge clk);
    end
  endtask

  task automatic name_take(input int take);
    overflow_take <= {4'(take / 4), 2'(take % 4)};
    overflow_sequence <= take / 4;
  endtask

  // requests from a replay, following the extrinsic input's protocol
  task automatic replay_traffic();
    forever begin
      int pick;
      repeat ($urandom_range(5, 60)) @(posedge clk);
      case ($urandom_range(0, 5))
        0, 1: begin
          if (!(m_reserved[0] || m_reserved[1] || m_reserved[2])) begin
            lookup_tag <= (recent_tags.size() > 0 && $urandom_range(0, 3) != 0) ?
                recent_tags[$urandom_range(0, recent_tags.size() - 1)] : 8'($urandom);
            lookup_valid <= 1'b1;
            @(posedge clk);
            lookup_valid <= 1'b0;
          end
        end
        2: begin
          pick = -1;
          for (int slot = 0; slot < SLOTS; slot++) if (m_reserved[slot]) pick = slot;
          // like the extrinsic input, no lock of a slot that a sector start supersedes in the cycle
          @(negedge clk);
          if (pick >= 0 && !(m_locked[0] || m_locked[1] || m_locked[2]) && m_state[pick] == READY &&
              !slot_superseded[pick]) begin
            lock_slot = 2'(pick);
            lock_valid = 1'b1;
            @(posedge clk);
            lock_valid <= 1'b0;
          end else if (pick >= 0 && m_state[pick] == LOST) begin
            reserve_clear <= 1'b1;
            @(posedge clk);
            reserve_clear <= 1'b0;
          end
        end
        3: begin
          if (m_locked[0] || m_locked[1] || m_locked[2]) begin
            unlock_valid <= 1'b1;
            @(posedge clk);
            unlock_valid <= 1'b0;
          end
        end
        4: begin
          if ($urandom_range(0, 3) == 0 && recent_takes.size() > 0) begin
            name_take(recent_takes[$urandom_range(0, recent_takes.size() - 1)]);
            overflow_valid <= 1'b1;
            @(posedge clk);
            overflow_valid <= 1'b0;
          end
        end
        default: begin
          // requests in the cycle in which the next sector takes its slot
          logic [7:0] sector_tag;
          int timeout = 400;
          do begin
            @(negedge clk);
            timeout--;
          end while (!(fr_valid && fr_sb[0]) && timeout > 0);
          if (timeout > 0) begin
            sector_tag = fr_sb[21:14];
            @(posedge clk);
            if ($urandom_range(0, 1) == 0 && !(m_reserved[0] || m_reserved[1] || m_reserved[2])) begin
              lookup_tag <= ($urandom_range(0, 2) != 0 || recent_tags.size() == 0) ? sector_tag :
                  recent_tags[$urandom_range(0, recent_tags.size() - 1)];
              lookup_valid <= 1'b1;
            end
            if (recent_takes.size() > 0) begin
              // mostly the take that the coming sector replaces, or the newest one
              int pick = recent_takes[$urandom_range(0, recent_takes.size() - 1)];
              int which = choose_slot();
              if ($urandom_range(0, 1) == 0 && which >= 0) begin
                for (int n = 0; n < recent_takes.size(); n++)
                  if (recent_takes[n] % 4 == which) pick = recent_takes[n];
              end else if ($urandom_range(0, 1) == 0) begin
                pick = recent_takes[recent_takes.size() - 1];
              end
              name_take(pick);
              overflow_valid <= 1'b1;
              same_cycle_overflows++;
            end
            @(posedge clk);
            lookup_valid <= 1'b0;
            overflow_valid <= 1'b0;
          end
        end
      endcase
    end
  endtask

  initial begin
    int sectors;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if (!$value$plusargs("sectors=%d", sectors)) sectors = 40;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    fork
      replay_traffic();
    join_none
    for (int n = 0; n < sectors; n++) begin
      logic [7:0] tag;
      int length;
      int abort_bit;
      tag = (recent_tags.size() > 0 && $urandom_range(0, 4) == 0) ?
          recent_tags[$urandom_range(0, recent_tags.size() - 1)] : 8'($urandom);
      length = ($urandom_range(0, 3) == 0) ? $urandom_range(512, 2000) : $urandom_range(512, 700);
      if (n == 3) length = 36864;
      abort_bit = ($urandom_range(0, 5) == 0) ? $urandom_range(0, length + 62) : -1;
      send_sector(tag, length, abort_bit, $urandom_range(0, 7) != 0);
      repeat ($urandom_range(2, 40)) @(posedge clk);
      fork
        read_slot(0, $urandom_range(0, 2));
        read_slot(1, $urandom_range(0, 2));
      join
      repeat (4) @(posedge clk);
      // a reset in the middle of traffic, then the first cycle after it
      if (n == sectors / 2) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        recent_tags.delete();
      end
    end
    repeat (20) @(posedge clk);
    if (checks < 1000 || reads_done < 100) fail($sformatf("too few checks (%0d) or reads (%0d)", checks, reads_done));
    if (same_cycle_lookups < 3 || same_cycle_overflows < 5 || overflows_ignored < 3)
      fail($sformatf("too few requests met a sector start: %0d lookups, %0d overflows, %0d overflows of a later take",
                     same_cycle_lookups, same_cycle_overflows, overflows_ignored));
    if (errors == 0) $display("PASS tb_sample_buffer: %0d sectors, %0d reads, %0d same-cycle lookups, %0d same-cycle overflows, %0d overflows of a replaced take, %0d checks", sectors_done, reads_done, same_cycle_lookups, same_cycle_overflows, overflows_ignored, checks);
    else $display("FAIL tb_sample_buffer: %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL tb_sample_buffer: watchdog");
    $finish;
  end

endmodule
