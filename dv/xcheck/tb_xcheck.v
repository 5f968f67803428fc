module tb_xcheck;

  localparam integer PERIOD = 10;
  localparam integer RESET_CYCLES = 16;
  localparam integer PREAMBLE_CYCLES = 120;
  localparam integer DATA_CYCLES = 200;
  localparam integer IDLE_CYCLES = 80;

  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_SCRATCH = 12'h004;
  localparam [11:0] ADDR_IRQ_MASK = 12'h104;
  localparam [31:0] ID_VALUE = 32'h5752_4303;
  localparam [31:0] SCRATCH_VALUE = 32'ha5c3_5a3c;

  reg clk;
  reg rst_n;

  reg adc_valid;
  reg [23:0] adc_data;
  reg read_gate;
  reg [7:0] sector_tag;
  reg [1:0] sector_zone;

  wire [6:0] afe_vga_code;
  wire [6:0] afe_offset_code;

  wire m_axis_llr_tvalid;
  reg m_axis_llr_tready;
  wire [31:0] m_axis_llr_tdata;
  wire [3:0] m_axis_llr_tkeep;
  wire m_axis_llr_tlast;
  wire [15:0] m_axis_llr_tuser;

  wire m_axis_rllr_tvalid;
  reg m_axis_rllr_tready;
  wire [31:0] m_axis_rllr_tdata;
  wire [3:0] m_axis_rllr_tkeep;
  wire m_axis_rllr_tlast;
  wire [15:0] m_axis_rllr_tuser;

  reg s_axis_ext_tvalid;
  wire s_axis_ext_tready;
  reg [31:0] s_axis_ext_tdata;
  reg [3:0] s_axis_ext_tkeep;
  reg s_axis_ext_tlast;
  reg [15:0] s_axis_ext_tuser;

  reg [11:0] s_apb_paddr;
  reg s_apb_psel;
  reg s_apb_penable;
  reg s_apb_pwrite;
  reg [31:0] s_apb_pwdata;
  reg [3:0] s_apb_pstrb;
  reg [2:0] s_apb_pprot;
  wire s_apb_pready;
  wire [31:0] s_apb_prdata;
  wire s_apb_pslverr;

  wire irq;

  wrc_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_valid(adc_valid),
      .adc_data(adc_data),
      .read_gate(read_gate),
      .sector_tag(sector_tag),
      .sector_zone(sector_zone),
      .afe_vga_code(afe_vga_code),
      .afe_offset_code(afe_offset_code),
      .m_axis_llr_tvalid(m_axis_llr_tvalid),
      .m_axis_llr_tready(m_axis_llr_tready),
      .m_axis_llr_tdata(m_axis_llr_tdata),
      .m_axis_llr_tkeep(m_axis_llr_tkeep),
      .m_axis_llr_tlast(m_axis_llr_tlast),
      .m_axis_llr_tuser(m_axis_llr_tuser),
      .m_axis_rllr_tvalid(m_axis_rllr_tvalid),
      .m_axis_rllr_tready(m_axis_rllr_tready),
      .m_axis_rllr_tdata(m_axis_rllr_tdata),
      .m_axis_rllr_tkeep(m_axis_rllr_tkeep),
      .m_axis_rllr_tlast(m_axis_rllr_tlast),
      .m_axis_rllr_tuser(m_axis_rllr_tuser),
      .s_axis_ext_tvalid(s_axis_ext_tvalid),
      .s_axis_ext_tready(s_axis_ext_tready),
      .s_axis_ext_tdata(s_axis_ext_tdata),
      .s_axis_ext_tkeep(s_axis_ext_tkeep),
      .s_axis_ext_tlast(s_axis_ext_tlast),
      .s_axis_ext_tuser(s_axis_ext_tuser),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(s_apb_pready),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pslverr(s_apb_pslverr),
      .irq(irq)
  );

  // clock and cycle count
  integer cycle;
  initial begin
    clk = 1'b0;
    cycle = 0;
    forever begin
      #(PERIOD / 2) clk = 1'b1;
      cycle = cycle + 1;
      #(PERIOD / 2) clk = 1'b0;
    end
  end

  // port check
  // ports are sampled half a cycle after each rising edge from the first one that sees rst_n low,
  // and inputs change one time unit after the edge, so paths from the inputs have settled
  localparam integer PORTS = 17;

  reg checking;
  integer control_unknown;
  integer data_unknown;
  integer errors;
  integer unknown_cycles[0:PORTS-1];
  integer port;

  task check_port;
    input integer index;
    input [8*20-1:0] name;
    input control;
    input unknown;
    begin
      if (unknown) begin
        if (unknown_cycles[index] == 0) begin
          $display("FAIL tb_xcheck: %0s is X or Z in cycle %0d", name, cycle);
        end
        unknown_cycles[index] = unknown_cycles[index] + 1;
        if (control) control_unknown = control_unknown + 1;
        else data_unknown = data_unknown + 1;
      end
    end
  endtask

  always @(negedge clk) begin
    if (checking) begin
      check_port(0, "afe_vga_code", 1'b1, ^afe_vga_code === 1'bx);
      check_port(1, "afe_offset_code", 1'b1, ^afe_offset_code === 1'bx);
      check_port(2, "m_axis_llr_tvalid", 1'b1, ^m_axis_llr_tvalid === 1'bx);
      check_port(3, "m_axis_llr_tdata", 1'b0, (m_axis_llr_tvalid === 1'b1) && (^m_axis_llr_tdata === 1'bx));
      check_port(4, "m_axis_llr_tkeep", 1'b0, (m_axis_llr_tvalid === 1'b1) && (^m_axis_llr_tkeep === 1'bx));
      check_port(5, "m_axis_llr_tlast", 1'b0, (m_axis_llr_tvalid === 1'b1) && (^m_axis_llr_tlast === 1'bx));
      check_port(6, "m_axis_llr_tuser", 1'b0, (m_axis_llr_tvalid === 1'b1) && (^m_axis_llr_tuser === 1'bx));
      check_port(7, "m_axis_rllr_tvalid", 1'b1, ^m_axis_rllr_tvalid === 1'bx);
      check_port(8, "m_axis_rllr_tdata", 1'b0, (m_axis_rllr_tvalid === 1'b1) && (^m_axis_rllr_tdata === 1'bx));
      check_port(9, "m_axis_rllr_tkeep", 1'b0, (m_axis_rllr_tvalid === 1'b1) && (^m_axis_rllr_tkeep === 1'bx));
      check_port(10, "m_axis_rllr_tlast", 1'b0, (m_axis_rllr_tvalid === 1'b1) && (^m_axis_rllr_tlast === 1'bx));
      check_port(11, "m_axis_rllr_tuser", 1'b0, (m_axis_rllr_tvalid === 1'b1) && (^m_axis_rllr_tuser === 1'bx));
      check_port(12, "s_axis_ext_tready", 1'b1, ^s_axis_ext_tready === 1'bx);
      check_port(13, "s_apb_pready", 1'b1, ^s_apb_pready === 1'bx);
      check_port(14, "s_apb_prdata", 1'b0, ^s_apb_prdata === 1'bx);
      check_port(15, "s_apb_pslverr", 1'b1, ^s_apb_pslverr === 1'bx);
      check_port(16, "irq", 1'b1, ^irq === 1'bx);
    end
  end

  // apb transfer
  reg [31:0] read_data;

  task apb_transfer;
    input write;
    input [11:0] address;
    input [31:0] data;
    integer waited;
    begin
      @(posedge clk);
      #1;
      s_apb_paddr = address;
      s_apb_psel = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite = write;
      s_apb_pwdata = write ? data : 32'd0;
      s_apb_pstrb = write ? 4'hf : 4'h0;
      @(posedge clk);
      #1;
      s_apb_penable = 1'b1;
      waited = 0;
      @(negedge clk);
      while (s_apb_pready !== 1'b1 && waited < 16) begin
        waited = waited + 1;
        @(negedge clk);
      end
      if (s_apb_pready !== 1'b1) begin
        errors = errors + 1;
        $display("FAIL tb_xcheck: no pready for address 0x%03h in cycle %0d", address, cycle);
      end
      if (s_apb_pslverr !== 1'b0) begin
        errors = errors + 1;
        $display("FAIL tb_xcheck: pslverr for address 0x%03h in cycle %0d", address, cycle);
      end
      read_data = s_apb_prdata;
      @(posedge clk);
      #1;
      s_apb_psel = 1'b0;
      s_apb_penable = 1'b0;
      s_apb_pwrite = 1'b0;
      s_apb_paddr = 12'd0;
      s_apb_pwdata = 32'd0;
      s_apb_pstrb = 4'h0;
    end
  endtask

  task apb_expect;
    input [11:0] address;
    input [31:0] expected;
    begin
      apb_transfer(1'b0, address, 32'd0);
      if (read_data !== expected) begin
        errors = errors + 1;
        $display("FAIL tb_xcheck: read 0x%08h from 0x%03h, expected 0x%08h", read_data, address,
                 expected);
      end
    end
  endtask

  // adc samples
  // 2t preamble with noise, then random data
  integer seed;
  integer lane;
  integer value;
  reg [23:0] word;

  task adc_cycle;
    input preamble;
    begin
      for (lane = 0; lane < 4; lane = lane + 1) begin
        if (preamble) value = (lane < 2 ? 18 : -18) + ($random(seed) % 4);
        else value = ($random(seed) & 1) ? 14 + ($random(seed) % 6) : -14 - ($random(seed) % 6);
        word[6*lane+:6] = value[5:0];
      end
      @(posedge clk);
      #1;
      adc_data = word;
      adc_valid = 1'b1;
    end
  endtask

  integer step;

  initial begin
    seed = 17;
    errors = 0;
    control_unknown = 0;
    data_unknown = 0;
    checking = 1'b0;
    for (port = 0; port < PORTS; port = port + 1) unknown_cycles[port] = 0;

    // idle inputs, reset held from time zero
    rst_n = 1'b0;
    adc_valid = 1'b0;
    adc_data = 24'd0;
    read_gate = 1'b0;
    sector_tag = 8'd0;
    sector_zone = 2'd0;
    m_axis_llr_tready = 1'b1;
    m_axis_rllr_tready = 1'b1;
    s_axis_ext_tvalid = 1'b0;
    s_axis_ext_tdata = 32'd0;
    s_axis_ext_tkeep = 4'h0;
    s_axis_ext_tlast = 1'b0;
    s_axis_ext_tuser = 16'd0;
    s_apb_paddr = 12'd0;
    s_apb_psel = 1'b0;
    s_apb_penable = 1'b0;
    s_apb_pwrite = 1'b0;
    s_apb_pwdata = 32'd0;
    s_apb_pstrb = 4'h0;
    s_apb_pprot = 3'd0;

    // reset from x
    @(posedge clk);
    checking = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // apb write and read
    apb_expect(ADDR_ID, ID_VALUE);
    apb_transfer(1'b1, ADDR_SCRATCH, SCRATCH_VALUE);
    apb_expect(ADDR_SCRATCH, SCRATCH_VALUE);
    apb_transfer(1'b1, ADDR_IRQ_MASK, 32'hffff_ffff);

    // one sector of adc input under the read gate
    @(posedge clk);
    #1;
    read_gate = 1'b1;
    sector_tag = 8'h5a;
    sector_zone = 2'd1;
    for (step = 0; step < PREAMBLE_CYCLES; step = step + 1) adc_cycle(1'b1);
    for (step = 0; step < DATA_CYCLES; step = step + 1) adc_cycle(1'b0);
    @(posedge clk);
    #1;
    read_gate = 1'b0;
    adc_valid = 1'b0;
    adc_data = 24'd0;

    // idle
    repeat (IDLE_CYCLES) @(posedge clk);
    apb_expect(ADDR_SCRATCH, SCRATCH_VALUE);
    @(negedge clk);

    // control outputs and data outputs are judged apart
    if (errors == 0 && control_unknown == 0) begin
      $display("PASS tb_xcheck control: control outputs known from the first reset edge to cycle %0d",
               cycle);
    end else begin
      $display("FAIL tb_xcheck control: %0d unknown control samples, %0d failed checks",
               control_unknown, errors);
    end
    if (errors == 0 && data_unknown == 0) begin
      $display("PASS tb_xcheck data: data outputs known where defined, from the first reset edge to cycle %0d", cycle);
    end else begin
      $display("FAIL tb_xcheck data: %0d unknown data samples, %0d failed checks", data_unknown,
               errors);
    end
    $finish;
  end

endmodule
