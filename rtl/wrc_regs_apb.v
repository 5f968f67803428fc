module wrc_regs_apb (
    input wire clk,
    input wire rst_n,

    // apb4 slave
    input  wire [11:0] s_apb_paddr,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [ 3:0] s_apb_pstrb,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    // decoded access
    output wire [ 5:0] word,
    output wire [ 1:0] bank_zone,
    output wire        in_global,
    output wire        in_status,
    output wire        in_staging,
    output wire        in_live,
    output wire        write_now,
    output wire [31:0] strobe_mask,
    output wire [31:0] set_bits,

    // decode and read data of the regions, for the word above
    input wire        global_defined,
    input wire        global_ro,
    input wire [31:0] global_rdata,
    input wire        status_defined,
    input wire        status_ro,
    input wire [31:0] status_rdata,
    input wire        bank_defined,
    input wire [31:0] bank_rdata
);

  localparam REG_W = 32;

  // regions, paddr[11:8]
  localparam [3:0] REGION_GLOBAL = 4'h0;
  localparam [3:0] REGION_STATUS = 4'h1;

  // apb phases
  reg captured_reg;
  reg error_reg;
  reg ready_reg;
  reg slverr_reg;
  reg [REG_W-1:0] rdata_reg;

  wire capture = s_apb_psel && !captured_reg;
  wire access_done = s_apb_psel && s_apb_penable && captured_reg;

  assign write_now = rst_n && access_done && s_apb_pwrite && !error_reg;

  assign s_apb_pready = ready_reg;
  assign s_apb_pslverr = slverr_reg;
  assign s_apb_prdata = rdata_reg;

  // address decode
  wire [3:0] region = s_apb_paddr[11:8];
  wire aligned = (s_apb_paddr[1:0] == 2'b00);

  assign word = s_apb_paddr[7:2];
  assign bank_zone = s_apb_paddr[9:8];
  assign in_global = aligned && (region == REGION_GLOBAL);
  assign in_status = aligned && (region == REGION_STATUS);
  assign in_staging = aligned && (s_apb_paddr[11:10] == 2'b01);
  assign in_live = aligned && (s_apb_paddr[11:10] == 2'b10);

  assign strobe_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  assign set_bits = s_apb_pwdata & strobe_mask;

  wire defined = (in_global && global_defined) || (in_status && status_defined) ||
      ((in_staging || in_live) && bank_defined);
  wire read_only = (in_global && global_ro) || (in_status && status_ro) || in_live;
  wire access_error = !defined || (s_apb_pwrite && read_only);

  wire [REG_W-1:0] read_value = (s_apb_pwrite || access_error) ? {REG_W{1'b0}} :
      in_global ? global_rdata : in_status ? status_rdata : bank_rdata;

  // read data and response are taken in the setup phase
  always @(posedge clk) begin
    if (!rst_n) begin
      captured_reg <= 1'b0;
      error_reg <= 1'b0;
      rdata_reg <= {REG_W{1'b0}};
    end else if (capture) begin
      captured_reg <= 1'b1;
      error_reg <= access_error;
      rdata_reg <= read_value;
    end else if (access_done || !s_apb_psel) begin
      captured_reg <= 1'b0;
    end
  end

  // ready for the cycle after the setup phase, which the protocol makes the access phase
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg  <= 1'b0;
      slverr_reg <= 1'b0;
    end else begin
      ready_reg  <= capture;
      slverr_reg <= capture && access_error;
    end
  end

endmodule
