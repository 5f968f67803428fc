module wrc_detector_bank_checker (
    input logic        clk,
    input logic        rst_n,
    input logic        fr_valid,
    input logic        fr_sos,
    input logic        fr_eos,
    input logic        fr_cwe,
    input logic        fr_abort,
    input logic [ 1:0] fr_last,
    input logic [ 7:0] fr_tag,
    input logic [15:0] fr_length,
    input logic        evt_pool_exhausted,
    input logic        line_valid,
    input logic [ 3:0] line_keep,
    input logic        line_first,
    input logic        line_last,
    input logic [ 7:0] line_tag
);

  // tags in sector order, and the bits received once each sector has ended
  int tags[$];
  int lengths[$];
  int word;
  int length;
  int position;
  logic dropped;
  logic in_sector;

  function automatic int received_bits(int index, int cw_length, logic abort, logic cwe,
                                       logic [1:0] lane);
    if (abort && cwe && (4 * index - 32 + int'(lane) < cw_length - 1)) begin
      return 4 * index - 31 + int'(lane);
    end
    return cw_length;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      tags.delete();
      lengths.delete();
      word <= 0;
      length <= 0;
      position <= 0;
      dropped <= 1'b0;
      in_sector <= 1'b0;
    end else begin
      if (fr_valid) begin
        word <= fr_sos ? 1 : word + 1;
        if (fr_sos) begin
          length  <= int'(fr_length);
          dropped <= 1'b0;
          tags.push_back(int'(fr_tag));
        end
        if (fr_sos || fr_eos) in_sector <= fr_sos && !fr_eos;
        if (fr_eos && (fr_sos || in_sector) && !dropped) begin
          lengths.push_back(
              received_bits(
              fr_sos ? 0 : word, fr_sos ? int'(fr_length) : length, fr_abort, fr_cwe, fr_last));
        end
      end

      // a sector without a table set gives no codeword
      if (evt_pool_exhausted) begin
        dropped <= 1'b1;
        if (tags.size() > 0) void'(tags.pop_back());
      end

      // every bit of a codeword once, in order, from bit 0 to its last received bit
      if (line_valid) begin
        if (line_first != (position == 0)) begin
          $error("wrc_detector_bank: first flag %0b at bit %0d", line_first, position);
        end
        if (tags.size() == 0) begin
          $error("wrc_detector_bank: line beat with no codeword");
        end else if (int'(line_tag) != tags[0]) begin
          $error("wrc_detector_bank: tag %0d, codeword %0d expected", line_tag, tags[0]);
        end
        if (line_last) begin
          if (lengths.size() == 0) begin
            $error("wrc_detector_bank: codeword %0d ended before its sector", line_tag);
          end else begin
            if (position + $countones(line_keep) != lengths[0]) begin
              $error("wrc_detector_bank: codeword %0d ended at bit %0d of %0d", line_tag,
                     position + $countones(line_keep), lengths[0]);
            end
            void'(lengths.pop_front());
          end
          if (tags.size() > 0) void'(tags.pop_front());
          position <= 0;
        end else begin
          if (lengths.size() > 0 && position + 4 >= lengths[0]) begin
            $error("wrc_detector_bank: codeword %0d ran past bit %0d", line_tag, lengths[0]);
          end
          position <= position + 4;
        end
      end
    end
  end

endmodule

bind wrc_detector_bank wrc_detector_bank_checker u_wrc_detector_bank_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .fr_valid          (fr_valid),
    .fr_sos            (fr_sb[0]),
    .fr_eos            (fr_sb[1]),
    .fr_cwe            (fr_sb[4]),
    .fr_abort          (fr_sb[6]),
    .fr_last           (fr_sb[8:7]),
    .fr_tag            (fr_sb[21:14]),
    .fr_length         (fr_desc[31:16]),
    .evt_pool_exhausted(evt_pool_exhausted),
    .line_valid        (line_valid),
    .line_keep         (line_keep),
    .line_first        (line_first),
    .line_last         (line_last),
    .line_tag          (line_tag)
);
