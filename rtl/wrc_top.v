module wrc_top (
    input  wire        clk,
    input  wire        rst_n,

    // adc
    input  wire        adc_valid,
    input  wire [23:0] adc_data,

    // sector control
    input  wire        read_gate,
    input  wire [7:0]  sector_tag,
    input  wire [1:0]  sector_zone,

    // afe
    output wire [6:0]  afe_vga_code,
    output wire [6:0]  afe_offset_code,

    // line llr stream
    output wire        m_axis_llr_tvalid,
    input  wire        m_axis_llr_tready,
    output wire [31:0] m_axis_llr_tdata,
    output wire [3:0]  m_axis_llr_tkeep,
    output wire        m_axis_llr_tlast,
    output wire [15:0] m_axis_llr_tuser,

    // replay llr stream
    output wire        m_axis_rllr_tvalid,
    input  wire        m_axis_rllr_tready,
    output wire [31:0] m_axis_rllr_tdata,
    output wire [3:0]  m_axis_rllr_tkeep,
    output wire        m_axis_rllr_tlast,
    output wire [15:0] m_axis_rllr_tuser,

    // extrinsic stream
    input  wire        s_axis_ext_tvalid,
    output wire        s_axis_ext_tready,
    input  wire [31:0] s_axis_ext_tdata,
    input  wire [3:0]  s_axis_ext_tkeep,
    input  wire        s_axis_ext_tlast,
    input  wire [15:0] s_axis_ext_tuser,

    // apb4
    input  wire [11:0] s_apb_paddr,
    input  wire        s_apb_psel,
    input  wire        s_apb_penable,
    input  wire        s_apb_pwrite,
    input  wire [31:0] s_apb_pwdata,
    input  wire [3:0]  s_apb_pstrb,
    input  wire [2:0]  s_apb_pprot,
    output wire        s_apb_pready,
    output wire [31:0] s_apb_prdata,
    output wire        s_apb_pslverr,

    output wire        irq
);

`include "wrc_defs.vh"

endmodule
