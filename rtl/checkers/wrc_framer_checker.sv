module wrc_framer_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        al_sos,
    input logic [ 2:0] al_seq,
    input logic        fr_valid,
    input logic [21:0] fr_sb,
    input logic [35:0] fr_desc,
    input logic        res_valid,
    input logic [ 2:0] res_seq,

    // internal state of the output and decision stages
    input logic              current_valid,
    input logic              current_retires,
    input logic              rec_create,
    input logic signed [5:0] depth,
    input logic              track_sos,
    input logic        [2:0] track_state
);

  localparam logic [15:0] HEAD_WORDS = 16'd8;
  localparam logic [15:0] LENGTH_MIN = 16'd512;
  localparam logic [15:0] LENGTH_MAX = 16'd36864;
  localparam int BUFFER_WORDS = 9;

  logic        open_reg;
  logic [15:0] count_reg;
  logic        cwe_seen_reg;
  logic [35:0] desc_reg;
  logic [21:0] sector_reg;
  logic [ 7:0] pending_reg;

  wire         sos = fr_sb[0];
  wire         eos = fr_sb[1];
  wire         head = fr_sb[2];
  wire         cws = fr_sb[3];
  wire         cwe = fr_sb[4];
  wire         tail = fr_sb[5];
  wire         abort = fr_sb[6];
  wire  [ 1:0] last = fr_sb[8:7];
  wire  [15:0] length = fr_desc[31:16];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_reg     <= 1'b0;
      count_reg    <= '0;
      cwe_seen_reg <= 1'b0;
      desc_reg     <= '0;
      sector_reg   <= '0;
      pending_reg  <= '0;
    end else begin
      if (fr_valid) begin
        open_reg     <= !eos;
        count_reg    <= sos ? 16'd1 : count_reg + 1'b1;
        cwe_seen_reg <= sos ? cwe : (cwe_seen_reg || cwe);
        desc_reg     <= fr_desc;
        sector_reg   <= fr_sb & 22'h3ffe00;
      end
      for (int unsigned seq = 0; seq < 8; seq++) begin
        if (al_sos && al_seq == seq[2:0]) pending_reg[seq] <= 1'b1;
        else if (res_valid && res_seq == seq[2:0]) pending_reg[seq] <= 1'b0;
      end
    end
  end

  // marker order on fr_
  a_sos_starts :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |-> (sos == !open_reg))
  else $error("wrc_framer: SOS missing at a sector start or inside a sector");

  a_head_words :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |->
                   head == (sos || (open_reg && count_reg < HEAD_WORDS)))
  else $error("wrc_framer: HEAD not on exactly the first eight words");

  a_cws_word :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |-> cws == (open_reg && count_reg == HEAD_WORDS))
  else $error("wrc_framer: CWS not on the ninth word");

  a_cwe_once :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && cwe |-> !(open_reg && cwe_seen_reg))
  else $error("wrc_framer: second CWE in a sector");

  a_cwe_before_eos :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && eos |-> cwe || (open_reg && cwe_seen_reg))
  else $error("wrc_framer: sector ended without CWE");

  a_tail_after_cwe :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && tail |-> open_reg && cwe_seen_reg && !cwe)
  else $error("wrc_framer: TAIL before the codeword ended");

  a_last_with_cwe :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && !cwe |-> last == 2'd0)
  else $error("wrc_framer: LAST set without CWE");

  a_last_of_codeword :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && cwe && !abort |-> last == length[1:0] - 2'd1)
  else $error("wrc_framer: LAST is not the lane of the last codeword bit");

  a_abort_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && abort |-> eos)
  else $error("wrc_framer: ABORT on a word that does not end the sector");

  a_sector_constant :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid && !sos |->
                   fr_desc == desc_reg && (fr_sb & 22'h3ffe00) == sector_reg)
  else $error("wrc_framer: descriptor or sector fields changed inside a sector");

  a_length_range :
  assert property (@(posedge clk) disable iff (!rst_n) fr_valid |-> length >= LENGTH_MIN && length <= LENGTH_MAX)
  else $error("wrc_framer: codeword length %0d out of range", length);

  // one result per sector
  a_result_pending :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> pending_reg[res_seq])
  else $error("wrc_framer: result for SEQ %0d that has no open sector", res_seq);

  a_result_before_reuse :
  assert property (@(posedge clk) disable iff (!rst_n) al_sos |-> !pending_reg[al_seq])
  else $error("wrc_framer: SEQ %0d starts again before its result", al_seq);

  // output buffer and sector records
  a_depth_bound :
  assert property (@(posedge clk) disable iff (!rst_n) current_valid |->
                   depth >= -6'sd1 && depth < 6'(BUFFER_WORDS))
  else $error("wrc_framer: output at buffer depth %0d", depth);

  a_record_room :
  assert property (@(posedge clk) disable iff (!rst_n) rec_create |-> !current_valid || current_retires)
  else $error("wrc_framer: new sector record while the previous sector still sends");

  a_sos_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) track_sos |-> track_state == 3'd0)
  else $error("wrc_framer: SOS while the previous sector is still open");

endmodule

bind wrc_framer wrc_framer_checker u_framer_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .al_sos         (al_valid && al_sb[0]),
    .al_seq         (al_sb[11:9]),
    .fr_valid       (fr_valid),
    .fr_sb          (fr_sb),
    .fr_desc        (fr_desc),
    .res_valid      (res_valid),
    .res_seq        (res_seq),
    .current_valid  (u_output.current_valid_reg),
    .current_retires(u_output.emit && u_output.final_word),
    .rec_create     (rec_create),
    .depth          (u_output.depth_reg),
    .track_sos      (search_valid && search_sb[0]),
    .track_state    (u_track.state_reg)
);
