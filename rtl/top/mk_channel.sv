// Menkent-RDC read/write channel

module mk_channel
  import mk_pkg::*;
#(
    parameter int READERS = 1,
    parameter int ENGINES = 2,
    parameter int SLOTS = 8,
    parameter int RECOVERY_SLOTS = 2,
    parameter int Z = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // ADC samples, lane 0 first in time
    input logic [READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc_data,

    // Gates
    input logic             i_rd_gate,
    input logic             i_wr_gate,
    input logic             i_sv_gate,
    input logic [SET_W-1:0] i_gate_set,
    input logic [TAG_W-1:0] i_gate_tag,

    // Read stream
    output logic              o_rs_tvalid,
    input  logic              i_rs_tready,
    output logic [DATA_W-1:0] o_rs_tdata,
    output logic              o_rs_tuser,
    output logic              o_rs_tlast,

    // Write stream
    input  logic              i_ws_tvalid,
    output logic              o_ws_tready,
    input  logic [DATA_W-1:0] i_ws_tdata,
    input  logic [ TAG_W-1:0] i_ws_tuser,
    input  logic              i_ws_tlast,

    // Servo stream
    output logic               o_ss_tvalid,
    input  logic               i_ss_tready,
    output logic [SERVO_W-1:0] o_ss_tdata,
    output logic               o_ss_tlast,

    // APB4
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Writer driver, bit 0 first in time
    output logic                              o_wr_enable,
    output logic [  LANES-1:0]                o_wr_bits,
    output logic [COUNT_W-1:0]                o_wr_count,
    output logic [  LANES-1:0][PRECOMP_W-1:0] o_wr_precomp,

    // Interrupt
    output logic o_irq
);

  // Read stream not built
  assign o_rs_tvalid = 1'b0;
  assign o_rs_tdata = '0;
  assign o_rs_tuser = 1'b0;
  assign o_rs_tlast = 1'b0;

  // Registers and write path not yet integrated
  assign o_ws_tready = 1'b0;
  assign o_prdata = '0;
  assign o_pready = 1'b0;
  assign o_pslverr = 1'b0;
  assign o_wr_enable = 1'b0;
  assign o_wr_bits = '0;
  assign o_wr_count = '0;
  assign o_wr_precomp = '0;
  assign o_irq = 1'b0;

  // Servo stream not built
  assign o_ss_tvalid = 1'b0;
  assign o_ss_tdata = '0;
  assign o_ss_tlast = 1'b0;

endmodule
