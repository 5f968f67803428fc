module wrc_llr_out_fifo #(
    parameter DEPTH   = 1024,
    parameter WIDTH   = 43,
    parameter ADDR_W  = $clog2(DEPTH),
    parameter COUNT_W = $clog2(DEPTH + 1)
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push,
    input  wire [WIDTH-1:0] push_data,
    input  wire             pop_ready,
    output wire             pop_valid,
    output wire [WIDTH-1:0] pop_data
);

  localparam [1:0] STAGE_DEPTH = 2'd2;

  reg  [ ADDR_W-1:0] wr_ptr_reg;
  reg  [ ADDR_W-1:0] wr_ptr_next;
  reg  [ ADDR_W-1:0] rd_ptr_reg;
  reg  [ ADDR_W-1:0] rd_ptr_next;
  reg  [COUNT_W-1:0] ram_count_reg;
  reg  [COUNT_W-1:0] ram_count_next;
  reg                fetch_reg;
  reg                fetch_next;

  // output stage, entry 0 is the head
  reg                head_valid_reg;
  reg                head_valid_next;
  reg  [  WIDTH-1:0] head_data_reg;
  reg  [  WIDTH-1:0] head_data_next;
  reg                spare_valid_reg;
  reg                spare_valid_next;
  reg  [  WIDTH-1:0] spare_data_reg;
  reg  [  WIDTH-1:0] spare_data_next;

  wire [  WIDTH-1:0] ram_rd_data;
  wire               pop;
  wire               fetch;
  wire [        1:0] stage_after_pop;

  assign pop = head_valid_reg & pop_ready;

  // fetch only when the stage can take the word a cycle later
  assign stage_after_pop = {1'b0, head_valid_reg} + {1'b0, spare_valid_reg} + {1'b0, fetch_reg} -
      {1'b0, pop};
  assign fetch = (ram_count_reg != {COUNT_W{1'b0}}) & (stage_after_pop < STAGE_DEPTH);

  always @(*) begin
    wr_ptr_next = wr_ptr_reg;
    rd_ptr_next = rd_ptr_reg;
    ram_count_next = ram_count_reg;
    fetch_next = fetch;

    if (push) begin
      wr_ptr_next = wr_ptr_reg + 1'b1;
    end
    if (fetch) begin
      rd_ptr_next = rd_ptr_reg + 1'b1;
    end
    ram_count_next = ram_count_reg + {{(COUNT_W - 1) {1'b0}}, push} -
        {{(COUNT_W - 1) {1'b0}}, fetch};
  end

  // output stage
  always @(*) begin
    head_valid_next  = head_valid_reg;
    head_data_next   = head_data_reg;
    spare_valid_next = spare_valid_reg;
    spare_data_next  = spare_data_reg;

    if (!head_valid_reg || pop) begin
      if (spare_valid_reg) begin
        head_valid_next  = 1'b1;
        head_data_next   = spare_data_reg;
        spare_valid_next = fetch_reg;
        spare_data_next  = ram_rd_data;
      end else begin
        head_valid_next = fetch_reg;
        head_data_next  = ram_rd_data;
      end
    end else if (fetch_reg) begin
      spare_valid_next = 1'b1;
      spare_data_next  = ram_rd_data;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      ram_count_reg <= {COUNT_W{1'b0}};
      fetch_reg <= 1'b0;
      head_valid_reg <= 1'b0;
      head_data_reg <= {WIDTH{1'b0}};
      spare_valid_reg <= 1'b0;
      spare_data_reg <= {WIDTH{1'b0}};
    end else begin
      wr_ptr_reg <= wr_ptr_next;
      rd_ptr_reg <= rd_ptr_next;
      ram_count_reg <= ram_count_next;
      fetch_reg <= fetch_next;
      head_valid_reg <= head_valid_next;
      head_data_reg <= head_data_next;
      spare_valid_reg <= spare_valid_next;
      spare_data_reg <= spare_data_next;
    end
  end

  wrc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(push_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  assign pop_valid = head_valid_reg;
  assign pop_data  = head_data_reg;

endmodule
