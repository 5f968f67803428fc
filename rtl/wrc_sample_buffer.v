module wrc_sample_buffer #(
    parameter SETS  = 16,
    parameter SET_W = 4
) (
    input wire clk,
    input wire rst_n,

    // framer stream
    input wire        fr_valid,
    input wire [31:0] fr_data,
    input wire [21:0] fr_sb,
    input wire [35:0] fr_desc,

    // table sets of the detector bank
    input  wire             snap_valid,
    input  wire             snap_ok,
    input  wire [SET_W-1:0] snap_set,
    output wire             pin_valid,
    output wire [SET_W-1:0] pin_set,
    output wire [ SETS-1:0] unpin_mask,

    // line packets that lost beats, by the take of their sector
    input wire       overflow_valid,
    input wire [5:0] overflow_take,

    // extrinsic requests
    input  wire       lookup_valid,
    input  wire [7:0] lookup_tag,
    output wire       lookup_hit,
    output wire [1:0] lookup_slot,
    output wire       lookup_refused,
    input  wire       reserve_clear,
    input  wire       lock_valid,
    input  wire [1:0] lock_slot,
    input  wire       unlock_valid,

    // slot table
    output wire [      5:0] slot_state,
    output wire [      2:0] slot_locked,
    output wire [      2:0] slot_reserved,
    output wire [      5:0] slot_age,
    output wire [     23:0] slot_tag,
    output wire [     47:0] slot_length,
    output wire [     11:0] slot_start,
    output wire [3*SET_W-1:0] slot_set,
    output wire [      2:0] slot_superseded,

    // replay reads, two streams
    input  wire [  1:0] rd_valid,
    input  wire [  3:0] rd_slot,
    input  wire [ 21:0] rd_word,
    output reg  [  1:0] rd_ready,
    output wire [  1:0] rd_data_valid,
    output wire [255:0] rd_data,

    // noise statistics read-back
    input  wire         rb_valid,
    output reg          rb_ready,
    input  wire [  1:0] rb_slot,
    input  wire [ 10:0] rb_word,
    output wire         rb_data_valid,
    output wire [255:0] rb_data,
    output wire [  1:0] wr_slot,
    output wire [  5:0] wr_take,

    output wire       evt_slot_lost,
    output wire [1:0] evt_not_replayable
);

  `include "wrc_defs.vh"

  localparam SLOTS = 3;
  localparam SLOT_W = 2;
  localparam DEPTH = 3584;
  localparam ADDR_W = 12;
  localparam WORD_W = 11;
  localparam COUNT_W = 14;
  localparam LINE_W = 256;
  localparam GROUP_W = 3;
  localparam [ADDR_W-1:0] SLOT_WORDS = 12'd1155;
  localparam [LINE_W-1:0] ERASED_LINE = {(LINE_W / WRC_EQ_W) {WRC_ERASED}};

  // input register
  reg                  in_valid_reg;
  reg [          31:0] in_data_reg;
  reg [  WRC_SB_W-1:0] in_sb_reg;
  reg [WRC_DESC_W-1:0] in_desc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid_reg <= 1'b0;
      in_data_reg <= 32'd0;
      in_sb_reg <= {WRC_SB_W{1'b0}};
      in_desc_reg <= {WRC_DESC_W{1'b0}};
    end else begin
      in_valid_reg <= fr_valid;
      in_data_reg <= fr_data;
      in_sb_reg <= fr_sb;
      in_desc_reg <= fr_desc;
    end
  end

  wire word_sos = in_valid_reg & in_sb_reg[WRC_SB_SOS];
  wire word_eos = in_valid_reg & in_sb_reg[WRC_SB_EOS];
  wire [SLOT_W-1:0] write_slot;
  wire [WRC_TAKE_COUNT_W-1:0] write_count;

  wrc_sample_buffer_slots #(
      .SLOTS  (SLOTS),
      .SLOT_W (SLOT_W),
      .SETS   (SETS),
      .SET_W  (SET_W),
      .COUNT_W(WRC_TAKE_COUNT_W)
  ) u_slots (
      .clk               (clk),
      .rst_n             (rst_n),
      .sos_valid         (word_sos),
      .sos_tag           (in_sb_reg[WRC_SB_TAG_LSB+:WRC_TAG_W]),
      .sos_length        (in_desc_reg[WRC_DESC_CWLEN_LSB+:WRC_CW_LEN_W]),
      .sos_start         (in_desc_reg[WRC_DESC_STATE_LSB+:WRC_STATE_W]),
      .eos_valid         (word_eos),
      .eos_abort         (in_sb_reg[WRC_SB_ABORT]),
      .write_slot        (write_slot),
      .write_count       (write_count),
      .ahead_valid       (fr_valid & fr_sb[WRC_SB_SOS]),
      .ahead_tag         (fr_sb[WRC_SB_TAG_LSB+:WRC_TAG_W]),
      .snap_valid        (snap_valid),
      .snap_ok           (snap_ok),
      .snap_set          (snap_set),
      .pin_valid         (pin_valid),
      .pin_set           (pin_set),
      .unpin_mask        (unpin_mask),
      .overflow_valid    (overflow_valid),
      .overflow_slot     (overflow_take[WRC_TAKE_SLOT_LSB+:WRC_SLOT_W]),
      .overflow_count    (overflow_take[WRC_TAKE_COUNT_LSB+:WRC_TAKE_COUNT_W]),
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
      .evt_slot_lost     (evt_slot_lost),
      .evt_not_replayable(evt_not_replayable)
  );

  assign wr_slot = write_slot;
  assign wr_take[WRC_TAKE_SLOT_LSB+:WRC_SLOT_W] = write_slot;
  assign wr_take[WRC_TAKE_COUNT_LSB+:WRC_TAKE_COUNT_W] = write_count;

  wire unused_ok;
  assign unused_ok = &{1'b0, in_desc_reg[WRC_DESC_CWLEN_LSB-1:0]};

  function [ADDR_W-1:0] slot_base;
    input [SLOT_W-1:0] slot;
    begin
      case (slot)
        2'd1: slot_base = SLOT_WORDS;
        2'd2: slot_base = SLOT_WORDS + SLOT_WORDS;
        default: slot_base = {ADDR_W{1'b0}};
      endcase
    end
  endfunction

  // gather eight words into one line
  reg active_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [LINE_W-1:0] gather_reg;
  reg write_reg;
  reg [ADDR_W-1:0] write_addr_reg;
  reg [LINE_W-1:0] write_data_reg;

  wire [COUNT_W-1:0] count = word_sos ? {COUNT_W{1'b0}} : count_reg;
  wire [GROUP_W-1:0] group = count[GROUP_W-1:0];
  wire [WORD_W-1:0] line_index = count[GROUP_W+:WORD_W];
  wire in_sector = word_sos | (in_valid_reg & active_reg);
  wire line_done = in_sector & ((group == {GROUP_W{1'b1}}) | word_eos);

  reg [LINE_W-1:0] gathered;
  integer lane_group;
  always @(*) begin
    gathered = gather_reg;
    for (lane_group = 0; lane_group < 8; lane_group = lane_group + 1) begin
      if (group == lane_group[GROUP_W-1:0]) begin
        gathered[lane_group*32+:32] = in_data_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      count_reg <= {COUNT_W{1'b0}};
      gather_reg <= ERASED_LINE;
      write_reg <= 1'b0;
      write_addr_reg <= {ADDR_W{1'b0}};
      write_data_reg <= {LINE_W{1'b0}};
    end else begin
      write_reg <= line_done;
      if (in_sector) begin
        active_reg <= !word_eos;
        count_reg <= count + 1'b1;
        gather_reg <= line_done ? ERASED_LINE : gathered;
      end
      if (line_done) begin
        write_addr_reg <= slot_base(write_slot) + {1'b0, line_index};
        write_data_reg <= gathered;
      end
    end
  end

  // one read in a cycle without a write, the streams in turn, then the read-back
  reg turn_reg;
  reg [ADDR_W-1:0] rd_addr;
  always @(*) begin
    rd_ready = 2'b00;
    rb_ready = 1'b0;
    if (!write_reg) begin
      if (rd_valid[0] & (!turn_reg | !rd_valid[1])) begin
        rd_ready[0] = 1'b1;
      end else if (rd_valid[1]) begin
        rd_ready[1] = 1'b1;
      end else if (rb_valid) begin
        rb_ready = 1'b1;
      end
    end
    if (rd_ready[1]) begin
      rd_addr = slot_base(rd_slot[SLOT_W+:SLOT_W]) + {1'b0, rd_word[WORD_W+:WORD_W]};
    end else if (rb_ready) begin
      rd_addr = slot_base(rb_slot) + {1'b0, rb_word};
    end else begin
      rd_addr = slot_base(rd_slot[0+:SLOT_W]) + {1'b0, rd_word[0+:WORD_W]};
    end
  end

  wire read_now = |rd_ready | rb_ready;
  wire [LINE_W-1:0] ram_data;

  wrc_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (read_now),
      .wr_en  (write_reg),
      .addr   (write_reg ? write_addr_reg : rd_addr),
      .wr_data(write_data_reg),
      .rd_data(ram_data)
  );

  // read pipeline, the word comes two cycles after the grant
  reg [2:0] pending_reg;
  reg [2:0] out_valid_reg;
  reg [LINE_W-1:0] out_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      turn_reg <= 1'b0;
      pending_reg <= 3'b000;
      out_valid_reg <= 3'b000;
      out_data_reg <= {LINE_W{1'b0}};
    end else begin
      if (rd_ready[0]) begin
        turn_reg <= 1'b1;
      end else if (rd_ready[1]) begin
        turn_reg <= 1'b0;
      end
      pending_reg   <= {rb_ready, rd_ready};
      out_valid_reg <= pending_reg;
      if (|pending_reg) begin
        out_data_reg <= ram_data;
      end
    end
  end

  assign rd_data_valid = out_valid_reg[1:0];
  assign rd_data = out_data_reg;
  assign rb_data_valid = out_valid_reg[2];
  assign rb_data = out_data_reg;

endmodule
