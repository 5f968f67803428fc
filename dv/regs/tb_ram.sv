module tb_ram_sp_unit #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter CYCLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic hold_writes,
    output int   errors,
    output int   reads,
    output logic done
);

  localparam ADDR_W = $clog2(DEPTH);

  logic              rd_en;
  logic              wr_en;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  logic              check_pending;
  logic [ WIDTH-1:0] expected;

  wrc_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rd_en),
      .wr_en  (wr_en),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | $urandom;
    return word;
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    done = 0;
    rd_en = 0;
    wr_en = 0;
    addr = '0;
    wr_data = '0;
    check_pending = 0;
    foreach (written[i]) written[i] = 0;
    @(negedge clk);
    while (!rst_n) @(negedge clk);
    for (int cycle = 0; cycle <= CYCLES; cycle++) begin
      int unsigned pick;
      if (check_pending) begin
        reads++;
        if (rd_data !== expected) begin
          errors++;
          if (errors < 5)
            $display("sp %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rd_data, expected);
        end
      end
      check_pending = 0;
      if (hold_writes) begin
        wr_en = 0;
        rd_en = 0;
        while (hold_writes) @(negedge clk);
      end
      pick = $urandom % 8;
      // keep a few hot addresses so reads find written words
      addr = (pick < 4) ? ADDR_W'($urandom % ((DEPTH < 8) ? DEPTH : 8)) : ADDR_W'($urandom % DEPTH);
      wr_data = random_word();
      wr_en = (cycle < CYCLES) && (($urandom % 3) == 0);
      rd_en = (cycle < CYCLES) && !wr_en && (($urandom % 2) == 0);
      if (rst_n && wr_en) begin
        model[addr]   = wr_data;
        written[addr] = 1;
      end
      if (rst_n && rd_en && written[addr]) begin
        check_pending = 1;
        expected = model[addr];
      end
      @(negedge clk);
    end
    done = 1;
  end

endmodule

module tb_ram_1r1w_unit #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 32,
    parameter CYCLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    input  logic hold_writes,
    output int   errors,
    output int   reads,
    output int   collisions,
    output logic done
);

  localparam ADDR_W = $clog2(DEPTH);

  logic              rd_en;
  logic              wr_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic [ WIDTH-1:0] rd_data;

  logic [ WIDTH-1:0] model         [DEPTH];
  bit                written       [DEPTH];
  logic              check_pending;
  logic [ WIDTH-1:0] expected;

  wrc_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int i = 0; i < WIDTH; i += 32) word = (word << 32) | $urandom;
    return word;
  endfunction

  initial begin
    errors = 0;
    reads = 0;
    collisions = 0;
    done = 0;
    rd_en = 0;
    wr_en = 0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    check_pending = 0;
    foreach (written[i]) written[i] = 0;
    @(negedge clk);
    while (!rst_n) @(negedge clk);
    for (int cycle = 0; cycle <= CYCLES; cycle++) begin
      if (check_pending) begin
        reads++;
        if (rd_data !== expected) begin
          errors++;
          if (errors < 5)
            $display("1r1w %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rd_data, expected);
        end
      end
      check_pending = 0;
      if (hold_writes) begin
        wr_en = 0;
        rd_en = 0;
        while (hold_writes) @(negedge clk);
      end
      wr_addr = ($urandom % 2) ? ADDR_W'($urandom % ((DEPTH < 8) ? DEPTH : 8)) : ADDR_W'($urandom % DEPTH);
      rd_addr = ($urandom % 4 == 0) ? wr_addr : ADDR_W'($urandom % DEPTH);
      if ($urandom % 2) rd_addr = ADDR_W'($urandom % ((DEPTH < 8) ? DEPTH : 8));
      wr_data = random_word();
      wr_en   = (cycle < CYCLES) && (($urandom % 2) == 0);
      rd_en   = (cycle < CYCLES) && (($urandom % 2) == 0);
      // the read sees the word before this cycle's write
      if (rst_n && rd_en && written[rd_addr]) begin
        check_pending = 1;
        expected = model[rd_addr];
        if (wr_en && wr_addr == rd_addr) collisions++;
      end
      if (rst_n && wr_en) begin
        model[wr_addr]   = wr_data;
        written[wr_addr] = 1;
      end
      @(negedge clk);
    end
    done = 1;
  end

endmodule

module tb_ram;

  localparam UNITS = 7;

  logic clk = 0;
  logic rst_n = 0;
  logic hold_writes = 0;
  int errors[UNITS];
  int reads[UNITS];
  int collisions[4];
  logic done[UNITS];

  always #1 clk = ~clk;

  // flops, macro tiles in depth and width, partial rows and columns
  tb_ram_sp_unit #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_sp_flops (
      .clk(clk),
      .rst_n(rst_n),
      .hold_writes(hold_writes),
      .errors(errors[0]),
      .reads(reads[0]),
      .done(done[0])
  );
  tb_ram_sp_unit #(
      .DEPTH(3584),
      .WIDTH(256)
  ) u_sp_buffer (
      .clk(clk),
      .rst_n(rst_n),
      .hold_writes(hold_writes),
      .errors(errors[1]),
      .reads(reads[1]),
      .done(done[1])
  );
  tb_ram_sp_unit #(
      .DEPTH(300),
      .WIDTH(70)
  ) u_sp_odd (
      .clk(clk),
      .rst_n(rst_n),
      .hold_writes(hold_writes),
      .errors(errors[2]),
      .reads(reads[2]),
      .done(done[2])
  );
  tb_ram_1r1w_unit #(
      .DEPTH(16),
      .WIDTH(53)
  ) u_rf_flops (
      .clk(clk),
      .rst_n(rst_n),
      .hold_writes(hold_writes),
      .errors(errors[3]),
      .reads(reads[3]),
      .collisions(collisions[0]),
      .done(done[3])
  );
  tb_ram_1r1w_unit #(
      .DEPTH(1024),
      .WIDTH(53)
  ) u_rf_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .hold_writes(hold_writes),
      .errors(errors[4]),
      .reads(reads[4]),
      .collisions(collisions[1]),
      .done(done[4])
  );
  tb_ram_1r1w_unit #(
      .DEPTH(320),
      .WIDTH(32)
  ) u_rf_store (
      .clk(clk),
      .rst_n(rst_n),
      .hold_writes(hold_writes),
      .errors(errors[5]),
      .reads(reads[5]),
      .collisions(collisions[2]),
      .done(done[5])
  );
  tb_ram_1r1w_unit #(
      .DEPTH(200),
      .WIDTH(100)
  ) u_rf_odd (
      .clk(clk),
      .rst_n(rst_n),
      .hold_writes(hold_writes),
      .errors(errors[6]),
      .reads(reads[6]),
      .collisions(collisions[3]),
      .done(done[6])
  );

  // tilings the architecture calls for
  function automatic int check_tiling(string name, int kind, int rows, int cols, int want_kind,
                                      int want_rows, int want_cols);
    if (kind != want_kind || rows != want_rows || cols != want_cols) begin
      $display("FAIL tiling %s: kind %0d %0dx%0d, expected kind %0d %0dx%0d", name, kind, rows,
               cols, want_kind, want_rows, want_cols);
      return 1;
    end
    $display("tiling %s: kind %0d, %0d rows x %0d columns", name, kind, rows, cols);
    return 0;
  endfunction

  initial begin
    int total_errors;
    int total_reads;
    int wait_cycles;
    total_errors = 0;
    total_reads  = 0;

    // 14 fakeram7_256x256 for the sample buffer, 8 fakeregfile_128x64 for a 1,024-beat fifo
    total_errors += check_tiling(
        "sp 3584x256", u_sp_buffer.dut.KIND, u_sp_buffer.dut.ROWS, u_sp_buffer.dut.COLS, 0, 14, 1
    );
    total_errors += check_tiling(
        "1r1w 1024x53", u_rf_fifo.dut.KIND, u_rf_fifo.dut.ROWS, u_rf_fifo.dut.COLS, 0, 8, 1
    );
    if (u_sp_flops.dut.USE_FLOPS != 1 || u_rf_flops.dut.USE_FLOPS != 1 ||
        u_sp_odd.dut.USE_FLOPS != 0 || u_rf_odd.dut.USE_FLOPS != 0) begin
      $display("FAIL flop or macro choice at the 4,096-bit limit");
      total_errors++;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1;

    // reset in mid-traffic, accesses during it must be ignored
    repeat (5000) @(posedge clk);
    hold_writes <= 1;
    repeat (2) @(posedge clk);
    rst_n <= 0;
    @(negedge clk);
    force u_sp_odd.wr_en = 1;
    force u_sp_odd.addr = '0;
    force u_rf_odd.wr_en = 1;
    force u_rf_odd.wr_addr = '0;
    repeat (6) @(posedge clk);
    @(negedge clk);
    release u_sp_odd.wr_en;
    release u_sp_odd.addr;
    release u_rf_odd.wr_en;
    release u_rf_odd.wr_addr;
    @(posedge clk);
    rst_n <= 1;
    hold_writes <= 0;

    wait_cycles = 0;
    while (!(done[0] && done[1] && done[2] && done[3] && done[4] && done[5] && done[6])) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 100000) begin
        $display("FAIL timeout");
        $finish;
      end
    end

    for (int i = 0; i < UNITS; i++) begin
      $display("unit %0d: %0d reads compared, %0d errors", i, reads[i], errors[i]);
      total_errors += errors[i];
      total_reads += reads[i];
      if (reads[i] < 1000) begin
        $display("FAIL unit %0d compared too few reads", i);
        total_errors++;
      end
    end
    for (int i = 0; i < 4; i++) begin
      $display("1r1w unit %0d: %0d reads of the word written in the same cycle", i, collisions[i]);
      if (collisions[i] < 50) begin
        $display("FAIL too few read-during-write collisions");
        total_errors++;
      end
    end
    if (total_errors == 0) $display("PASS tb_ram: %0d reads compared", total_reads);
    else $display("FAIL tb_ram: %0d errors", total_errors);
    $finish;
  end

endmodule
