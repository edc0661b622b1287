// ============================================================================
// kkp_top.v : Kokopu-RDC read channel top level
// ============================================================================

module kkp_top #(
`ifdef KKP_SMALL
    parameter integer READERS = 1,
    parameter integer LANES   = 4,
    parameter integer SLOTS   = 2
`else
    parameter integer READERS = 2,
    parameter integer LANES   = 8,
    parameter integer SLOTS   = 4
`endif
) (
    // clocks and resets
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           pclk,
    input  wire                           presetn,

    // APB4
    input  wire [11:0]                    paddr,
    input  wire                           psel,
    input  wire                           penable,
    input  wire                           pwrite,
    input  wire [31:0]                    pwdata,
    input  wire [3:0]                     pstrb,
    input  wire [2:0]                     pprot,
    output wire [31:0]                    prdata,
    output wire                           pready,
    output wire                           pslverr,

    // ADC and gates
    input  wire                           adc_vld,
    input  wire [READERS*LANES*8-1:0]     adc_smp,
    input  wire                           rd_gate,
    input  wire                           wr_gate,
    input  wire                           servo_gate,

    // commands and status
    input  wire                           s_cmd_tvalid,
    output wire                           s_cmd_tready,
    input  wire [63:0]                    s_cmd_tdata,
    output wire                           m_stat_tvalid,
    input  wire                           m_stat_tready,
    output wire [63:0]                    m_stat_tdata,

    // read data
    output wire                           m_rdata_tvalid,
    input  wire                           m_rdata_tready,
    output wire [63:0]                    m_rdata_tdata,
    output wire                           m_rdata_tlast,

    // write data and NRZ
    input  wire                           s_wdata_tvalid,
    output wire                           s_wdata_tready,
    input  wire [63:0]                    s_wdata_tdata,
    input  wire                           s_wdata_tlast,
    output wire                           m_nrz_valid,
    input  wire                           m_nrz_ready,
    output wire [7:0]                     m_nrz_data,
    output wire [15:0]                    m_nrz_pcomp,

    // servo result
    output wire                           m_servo_tvalid,
    input  wire                           m_servo_tready,
    output wire [63:0]                    m_servo_tdata,

    output wire                           irq
);

endmodule
