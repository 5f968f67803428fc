module wrc_regs_status (
    input wire clk,
    input wire rst_n,

    // decoded access
    input  wire [ 5:0] word,
    input  wire        status_write,
    // only the interrupt bits of the mask and the data are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [31:0] strobe_mask,
    input  wire [31:0] set_bits,
    input  wire [31:0] wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        status_defined,
    output wire        status_ro,
    output reg  [31:0] status_rdata,

    output wire irq,

    // sector starts and results
    input wire       sos_pulse,
    input wire       res_valid,
    input wire [2:0] res_seq,
    input wire [1:0] res_code,

    // noise statistics report
    input wire         ns_stat_valid,
    input wire [  2:0] ns_stat_seq,
    input wire [  1:0] ns_stat_zone,
    input wire [ 15:0] ns_stat_snr,
    input wire [ 16:0] ns_stat_bits,
    input wire [191:0] ns_stat_mse,
    input wire [ 31:0] ns_records,

    // status events
    input wire       evt_adc_gap,
    input wire       evt_freq_sat,
    input wire       evt_phase_sat,
    input wire       evt_al_overflow,
    input wire       evt_eq_saturation,
    input wire       evt_alternate,
    input wire       evt_llr_overflow,
    input wire       evt_llr_drop,
    input wire [7:0] evt_llr_drop_tag,
    input wire       evt_pool_exhausted,
    input wire [7:0] evt_pool_tag,
    input wire       evt_ext_drop,
    input wire       evt_ext_length,
    input wire       evt_ta,
    input wire       evt_ns_done,
    input wire       evt_ns_discard,
    input wire       evt_ns_withheld,
    input wire       evt_wb_overrun,
    input wire       evt_seq_overrun,

    // replay status
    input wire [ 7:0] evt_ext_drop_tag,
    input wire [ 7:0] evt_ext_length_tag,
    input wire        evt_replay_start,
    input wire [ 7:0] evt_replay_tag,
    input wire        evt_replay_done,
    input wire        evt_slot_lost,
    input wire [ 1:0] evt_not_replayable,
    input wire [ 5:0] rp_slot_state,
    input wire [ 2:0] rp_slot_locked,
    input wire [ 2:0] rp_slot_reserved,
    input wire [ 5:0] rp_slot_age,
    input wire [23:0] rp_slot_tag,

    // timing and equalizer status
    input wire        evt_fit_clamp,
    input wire        evt_wb_clamp,
    input wire        evt_eq_adapt_limit,
    input wire        st_fit_valid,
    input wire [15:0] st_fit_freq
);

  localparam REG_W = 32;
  localparam ZONES = 4;

  // status words
  localparam [5:0] WORD_IRQ_RAW = 6'd0;
  localparam [5:0] WORD_IRQ_MASK = 6'd1;
  localparam [5:0] WORD_IRQ_STATUS = 6'd2;
  localparam [5:0] WORD_LAST_RESULT = 6'd3;
  localparam [5:0] WORD_DROP_TAGS = 6'd4;
  localparam [5:0] WORD_COUNT_CLEAR = 6'd5;
  localparam [5:0] WORD_COUNT_FIRST = 6'd8;
  localparam [5:0] WORD_COUNT_LAST = 6'd12;
  localparam [5:0] WORD_NS_SNR = 6'd24;
  localparam [5:0] WORD_NS_BITS = 6'd25;
  localparam [5:0] WORD_TA_COUNT = 6'd26;
  localparam [5:0] WORD_NS_WITHHELD = 6'd27;
  localparam [5:0] WORD_NS_WITHHELD_FIRST = 6'd28;
  localparam [5:0] WORD_NS_WITHHELD_LAST = 6'd31;
  localparam [5:0] WORD_NS_MSE_FIRST = 6'd32;
  localparam [5:0] WORD_NS_MSE_LAST = 6'd39;
  localparam PATTERNS = 8;
  localparam MSE_W = 24;
  localparam [31:0] MSE_STRIDE = MSE_W;
  localparam [5:0] WORD_RP_SLOTS = 6'd16;
  localparam [5:0] WORD_RP_SLOT_TAGS = 6'd17;
  localparam [5:0] WORD_RP_EXT_TAGS = 6'd18;
  localparam [5:0] WORD_RP_COUNT_CLEAR = 6'd19;
  localparam [5:0] WORD_RP_COUNT_FIRST = 6'd20;
  localparam [5:0] WORD_RP_COUNT_LAST = 6'd23;
  localparam [5:0] WORD_TR_LAST_FIT = 6'd48;
  localparam [5:0] WORD_NS_RECORDS = 6'd49;

  // interrupt sources
  localparam IRQ_SECTOR = 0;
  localparam IRQ_SYNC_MISS = 1;
  localparam IRQ_ABORT = 2;
  localparam IRQ_ABORT_EARLY = 3;
  localparam IRQ_ALTERNATE = 4;
  localparam IRQ_AL_OVERFLOW = 5;
  localparam IRQ_LLR_OVERFLOW = 6;
  localparam IRQ_LLR_DROP = 7;
  localparam IRQ_POOL_EXHAUSTED = 8;
  localparam IRQ_ADC_GAP = 9;
  localparam IRQ_EQ_SATURATION = 10;
  localparam IRQ_EXT_DROP = 11;
  localparam IRQ_EXT_LENGTH = 12;
  localparam IRQ_WB_OVERRUN = 13;
  localparam IRQ_SEQ_OVERRUN = 14;
  localparam IRQ_FREQ_SAT = 15;
  localparam IRQ_PHASE_SAT = 16;
  localparam IRQ_REPLAY_DONE = 17;
  localparam IRQ_SLOT_LOST = 18;
  localparam IRQ_NOT_REPLAYABLE = 19;
  localparam IRQ_TA = 20;
  localparam IRQ_NS_DONE = 21;
  localparam IRQ_NS_DISCARD = 22;
  localparam IRQ_TR_FIT_CLAMP = 23;
  localparam IRQ_TR_WB_CLAMP = 24;
  localparam IRQ_EQ_ADAPT_LIMIT = 25;
  localparam IRQ_NS_WITHHELD = 26;
  localparam IRQ_BITS = 27;
  localparam [IRQ_BITS-1:0] IRQ_DEFINED = 27'h7ff_ffff;

  // counters
  localparam COUNT_SECTOR = 0;
  localparam COUNT_SYNC_MISS = 1;
  localparam COUNT_ABORT = 2;
  localparam COUNT_LLR_OVERFLOW = 3;
  localparam COUNT_AL_OVERFLOW = 4;
  localparam COUNT_NS_WITHHELD = 5;
  localparam COUNTERS = 5;

  // replay counters
  localparam RP_COUNT_REPLAY = 0;
  localparam RP_COUNT_EXT_DROP = 1;
  localparam RP_COUNT_EXT_LENGTH = 2;
  localparam RP_COUNT_NOT_REPLAYABLE = 3;
  localparam RP_COUNTERS = 4;

  localparam [1:0] RES_SYNC_MISS = 2'd1;
  localparam [1:0] RES_ABORT = 2'd2;
  localparam [1:0] RES_ABORT_EARLY = 2'd3;

  assign status_ro = (word == WORD_IRQ_STATUS) || (word == WORD_LAST_RESULT) ||
      (word == WORD_DROP_TAGS) || (word == WORD_TR_LAST_FIT) || (word == WORD_NS_RECORDS) ||
      ((word >= WORD_COUNT_FIRST) && (word <= WORD_COUNT_LAST)) ||
      (word == WORD_NS_SNR) || (word == WORD_NS_BITS) || (word == WORD_TA_COUNT) ||
      ((word >= WORD_NS_WITHHELD_FIRST) && (word <= WORD_NS_WITHHELD_LAST)) ||
      ((word >= WORD_NS_MSE_FIRST) && (word <= WORD_NS_MSE_LAST)) ||
      (word == WORD_RP_SLOTS) || (word == WORD_RP_SLOT_TAGS) || (word == WORD_RP_EXT_TAGS) ||
      ((word >= WORD_RP_COUNT_FIRST) && (word <= WORD_RP_COUNT_LAST));
  assign status_defined = status_ro || (word == WORD_IRQ_RAW) || (word == WORD_IRQ_MASK) ||
      (word == WORD_COUNT_CLEAR) || (word == WORD_RP_COUNT_CLEAR) || (word == WORD_NS_WITHHELD);

  // interrupt status
  reg irq_reg;
  reg [IRQ_BITS-1:0] irq_raw_reg;
  reg [IRQ_BITS-1:0] irq_mask_reg;
  reg [IRQ_BITS-1:0] events;
  reg [8:0] last_result_reg;
  reg [7:0] drop_tag_reg;
  reg [7:0] pool_tag_reg;
  reg [7:0] ext_drop_tag_reg;
  reg [7:0] ext_length_tag_reg;
  reg [7:0] replay_tag_reg;
  reg [16:0] last_fit_reg;

  always @(*) begin
    events = {IRQ_BITS{1'b0}};
    events[IRQ_SECTOR] = res_valid;
    events[IRQ_SYNC_MISS] = res_valid && (res_code == RES_SYNC_MISS);
    events[IRQ_ABORT] = res_valid && (res_code == RES_ABORT);
    events[IRQ_ABORT_EARLY] = res_valid && (res_code == RES_ABORT_EARLY);
    events[IRQ_ALTERNATE] = evt_alternate;
    events[IRQ_AL_OVERFLOW] = evt_al_overflow;
    events[IRQ_LLR_OVERFLOW] = evt_llr_overflow;
    events[IRQ_LLR_DROP] = evt_llr_drop;
    events[IRQ_POOL_EXHAUSTED] = evt_pool_exhausted;
    events[IRQ_ADC_GAP] = evt_adc_gap;
    events[IRQ_EQ_SATURATION] = evt_eq_saturation;
    events[IRQ_EXT_DROP] = evt_ext_drop;
    events[IRQ_EXT_LENGTH] = evt_ext_length;
    events[IRQ_WB_OVERRUN] = evt_wb_overrun;
    events[IRQ_SEQ_OVERRUN] = evt_seq_overrun;
    events[IRQ_FREQ_SAT] = evt_freq_sat;
    events[IRQ_PHASE_SAT] = evt_phase_sat;
    events[IRQ_TA] = evt_ta;
    events[IRQ_NS_DONE] = evt_ns_done;
    events[IRQ_NS_DISCARD] = evt_ns_discard;
    events[IRQ_REPLAY_DONE] = evt_replay_done;
    events[IRQ_SLOT_LOST] = evt_slot_lost;
    events[IRQ_NOT_REPLAYABLE] = |evt_not_replayable;
    events[IRQ_TR_FIT_CLAMP] = evt_fit_clamp;
    events[IRQ_TR_WB_CLAMP] = evt_wb_clamp;
    events[IRQ_EQ_ADAPT_LIMIT] = evt_eq_adapt_limit;
    events[IRQ_NS_WITHHELD] = evt_ns_withheld;
  end

  wire [IRQ_BITS-1:0] irq_clear =
      (status_write && (word == WORD_IRQ_RAW)) ? set_bits[IRQ_BITS-1:0] : {IRQ_BITS{1'b0}};
  wire [IRQ_BITS-1:0] mask_strobe =
      (status_write && (word == WORD_IRQ_MASK)) ? (strobe_mask[IRQ_BITS-1:0] & IRQ_DEFINED) :
      {IRQ_BITS{1'b0}};

  wire [IRQ_BITS-1:0] irq_raw_next = (irq_raw_reg & ~irq_clear) | events;
  wire [IRQ_BITS-1:0] irq_mask_next =
      (irq_mask_reg & ~mask_strobe) | (wdata[IRQ_BITS-1:0] & mask_strobe);

  // an event wins over a clear in the same cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      irq_reg <= 1'b0;
      irq_raw_reg <= {IRQ_BITS{1'b0}};
      irq_mask_reg <= {IRQ_BITS{1'b0}};
      last_result_reg <= 9'd0;
      drop_tag_reg <= 8'd0;
      pool_tag_reg <= 8'd0;
      ext_drop_tag_reg <= 8'd0;
      ext_length_tag_reg <= 8'd0;
      replay_tag_reg <= 8'd0;
      last_fit_reg <= 17'd0;
    end else begin
      if (evt_ext_drop) begin
        ext_drop_tag_reg <= evt_ext_drop_tag;
      end
      if (evt_ext_length) begin
        ext_length_tag_reg <= evt_ext_length_tag;
      end
      if (evt_replay_start) begin
        replay_tag_reg <= evt_replay_tag;
      end
      irq_reg <= |(irq_raw_next & irq_mask_next);
      irq_raw_reg <= irq_raw_next;
      irq_mask_reg <= irq_mask_next;
      if (res_valid) begin
        last_result_reg <= {1'b1, 2'b00, res_code, 1'b0, res_seq};
      end
      if (evt_llr_drop) begin
        drop_tag_reg <= evt_llr_drop_tag;
      end
      if (evt_pool_exhausted) begin
        pool_tag_reg <= evt_pool_tag;
      end
      if (st_fit_valid) begin
        last_fit_reg <= {1'b1, st_fit_freq};
      end
    end
  end

  assign irq = irq_reg;

  // noise statistics report and asperity count
  reg [              25:0] ns_snr_reg;
  reg [              16:0] ns_bits_reg;
  reg [PATTERNS*MSE_W-1:0] ns_mse_reg;
  reg [              31:0] ta_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ns_snr_reg   <= 26'd0;
      ns_bits_reg  <= 17'd0;
      ns_mse_reg   <= {(PATTERNS * MSE_W) {1'b0}};
      ta_count_reg <= 32'd0;
    end else begin
      if (ns_stat_valid) begin
        ns_snr_reg  <= {evt_ns_withheld, 1'b1, 2'd0, ns_stat_zone, 1'b0, ns_stat_seq, ns_stat_snr};
        ns_bits_reg <= ns_stat_bits;
        ns_mse_reg  <= ns_stat_mse;
      end
      ta_count_reg <= ta_count_reg + {31'd0, evt_ta};
    end
  end

  // withheld records of each zone
  reg [ZONES-1:0] ns_withheld_reg;
  reg [31:0] ns_withheld_count_reg[0:ZONES-1];
  wire [ZONES-1:0] withheld_clear =
      (status_write && (word == WORD_NS_WITHHELD)) ? set_bits[ZONES-1:0] : {ZONES{1'b0}};
  wire [ZONES-1:0] withheld_event = {ZONES{evt_ns_withheld}} & (4'b0001 << ns_stat_zone);
  wire withheld_count_clear =
      status_write && (word == WORD_COUNT_CLEAR) && set_bits[COUNT_NS_WITHHELD];

  always @(posedge clk) begin : p_withheld
    integer zone;
    for (zone = 0; zone < ZONES; zone = zone + 1) begin
      if (!rst_n) begin
        ns_withheld_reg[zone] <= 1'b0;
        ns_withheld_count_reg[zone] <= 32'd0;
      end else begin
        ns_withheld_reg[zone] <= (ns_withheld_reg[zone] && !withheld_clear[zone]) ||
            withheld_event[zone];
        ns_withheld_count_reg[zone] <= (withheld_count_clear ? 32'd0 : ns_withheld_count_reg[zone]) +
            {31'd0, withheld_event[zone]};
      end
    end
  end

  // counters
  reg [31:0] count_reg[0:COUNTERS-1];
  reg count_step[0:COUNTERS-1];
  wire [COUNTERS-1:0] count_clear =
      (status_write && (word == WORD_COUNT_CLEAR)) ? set_bits[COUNTERS-1:0] : {COUNTERS{1'b0}};

  always @(*) begin
    count_step[COUNT_SECTOR] = sos_pulse;
    count_step[COUNT_SYNC_MISS] = events[IRQ_SYNC_MISS];
    count_step[COUNT_ABORT] = events[IRQ_ABORT] || events[IRQ_ABORT_EARLY];
    count_step[COUNT_LLR_OVERFLOW] = evt_llr_overflow;
    count_step[COUNT_AL_OVERFLOW] = evt_al_overflow;
  end

  // a cleared counter still counts the event of the clearing cycle
  always @(posedge clk) begin : p_counters
    integer index;
    for (index = 0; index < COUNTERS; index = index + 1) begin
      if (!rst_n) begin
        count_reg[index] <= 32'd0;
      end else begin
        count_reg[index] <= (count_clear[index] ? 32'd0 : count_reg[index]) +
            {31'd0, count_step[index]};
      end
    end
  end

  // replay counters
  reg [31:0] rp_count_reg[0:RP_COUNTERS-1];
  reg [1:0] rp_count_step[0:RP_COUNTERS-1];
  wire [RP_COUNTERS-1:0] rp_count_clear =
      (status_write && (word == WORD_RP_COUNT_CLEAR)) ? set_bits[RP_COUNTERS-1:0] :
      {RP_COUNTERS{1'b0}};

  always @(*) begin
    rp_count_step[RP_COUNT_REPLAY] = {1'b0, evt_replay_done};
    rp_count_step[RP_COUNT_EXT_DROP] = {1'b0, evt_ext_drop};
    rp_count_step[RP_COUNT_EXT_LENGTH] = {1'b0, evt_ext_length};
    rp_count_step[RP_COUNT_NOT_REPLAYABLE] = evt_not_replayable;
  end

  always @(posedge clk) begin : p_rp_counters
    integer index;
    for (index = 0; index < RP_COUNTERS; index = index + 1) begin
      if (!rst_n) begin
        rp_count_reg[index] <= 32'd0;
      end else begin
        rp_count_reg[index] <= (rp_count_clear[index] ? 32'd0 : rp_count_reg[index]) +
            {30'd0, rp_count_step[index]};
      end
    end
  end

  // slot table view
  wire [REG_W-1:0] rp_slots_word;
  genvar slot_view;
  generate
    for (slot_view = 0; slot_view < 3; slot_view = slot_view + 1) begin : g_rp_slots
      assign rp_slots_word[8*slot_view+:8] = {
        2'b00,
        rp_slot_age[2*slot_view+:2],
        rp_slot_reserved[slot_view],
        rp_slot_locked[slot_view],
        rp_slot_state[2*slot_view+:2]
      };
    end
  endgenerate
  assign rp_slots_word[31:24] = 8'd0;

  // read data
  always @(*) begin
    status_rdata = {REG_W{1'b0}};
    case (word)
      WORD_IRQ_RAW: status_rdata[IRQ_BITS-1:0] = irq_raw_reg;
      WORD_IRQ_MASK: status_rdata[IRQ_BITS-1:0] = irq_mask_reg;
      WORD_IRQ_STATUS: status_rdata[IRQ_BITS-1:0] = irq_raw_reg & irq_mask_reg;
      WORD_LAST_RESULT: status_rdata[8:0] = last_result_reg;
      WORD_DROP_TAGS: status_rdata[15:0] = {pool_tag_reg, drop_tag_reg};
      WORD_NS_SNR: status_rdata[25:0] = ns_snr_reg;
      WORD_NS_WITHHELD: status_rdata[ZONES-1:0] = ns_withheld_reg;
      WORD_NS_RECORDS: status_rdata = ns_records;
      WORD_NS_BITS: status_rdata[16:0] = ns_bits_reg;
      WORD_TA_COUNT: status_rdata = ta_count_reg;
      WORD_RP_SLOTS: status_rdata = rp_slots_word;
      WORD_RP_SLOT_TAGS: status_rdata[23:0] = rp_slot_tag;
      WORD_RP_EXT_TAGS: status_rdata[23:0] = {replay_tag_reg, ext_length_tag_reg, ext_drop_tag_reg};
      WORD_TR_LAST_FIT: status_rdata = {last_fit_reg[16], 15'd0, last_fit_reg[15:0]};
      default: begin
        if ((word >= WORD_COUNT_FIRST) && (word <= WORD_COUNT_LAST)) begin
          status_rdata = count_reg[word[2:0]];
        end
        if ((word >= WORD_NS_MSE_FIRST) && (word <= WORD_NS_MSE_LAST)) begin
          status_rdata[MSE_W-1:0] = ns_mse_reg[{29'd0, word[2:0]}*MSE_STRIDE+:MSE_W];
        end
        if ((word >= WORD_NS_WITHHELD_FIRST) && (word <= WORD_NS_WITHHELD_LAST)) begin
          status_rdata = ns_withheld_count_reg[word[1:0]];
        end
        if ((word >= WORD_RP_COUNT_FIRST) && (word <= WORD_RP_COUNT_LAST)) begin
          status_rdata = rp_count_reg[word[1:0]];
        end
      end
    endcase
  end

endmodule
