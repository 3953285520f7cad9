// Idle read path for the write-side testbench

// The write-side build puts this module in place of the read path, so that the write path, the
// gates and the registers build in a small part of the channel's compile time. A read gate is
// accepted by the gates but starts nothing here, every stream and event output stays low, and a
// recovery region access gets an error. Tests that read a sector, a status or the recovery region
// need the full configurations.
module mk_read_path
  import mk_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter  int READERS        = 1,
    parameter  int ENGINES        = 2,
    parameter  int SLOTS          = 8,
    parameter  int RECOVERY_SLOTS = 2,
    parameter  int Z              = 256,
    localparam int RECORDS        = 2 * SLOTS,
    localparam int BUFFERS        = SLOTS + RECOVERY_SLOTS,
    localparam int REC_W          = $clog2(RECORDS),
    localparam int BUF_W          = $clog2(BUFFERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [READERS-1:0][LANES-1:0][ADC_W-1:0] i_adc_data,

    input logic             i_rd_start,
    input logic             i_rd_stop,
    input logic [SET_W-1:0] i_gate_set,
    input logic [TAG_W-1:0] i_gate_tag,

    input zrow_t i_zrow,

    input  logic                  i_zrow_work,
    input  logic                  i_adapt_eq,
    input  logic                  i_adapt_det,
    output logic                  o_wb_valid,
    input  logic                  i_wb_ready,
    output logic [     SET_W-1:0] o_wb_set,
    output logic [ZROW_IDX_W-1:0] o_wb_row,
    output logic [    ZROW_W-1:0] o_wb_data,

    input logic                            i_dec_we,
    input logic [               NNZ_W-1:0] i_dec_addr,
    input logic [mk_ldpc_pkg::ENTRY_W-1:0] i_dec_entry,
    input logic [             LAYER_W-1:0] i_code_mb,
    input logic [               COL_W-1:0] i_code_nb,
    input logic                            i_code_valid,

    input  logic        [CREDIT_W-2:0] i_credit_cap,
    output logic signed [CREDIT_W-1:0] o_credit,

    input  logic                  i_rec_valid,
    input  logic                  i_rec_write,
    input  logic [          11:0] i_rec_addr,
    input  logic [APB_DATA_W-1:0] i_rec_wdata,
    output logic [APB_DATA_W-1:0] o_rec_rdata,
    output logic                  o_rec_error,

    output logic              o_rs_tvalid,
    input  logic              i_rs_tready,
    output logic [DATA_W-1:0] o_rs_tdata,
    output logic              o_rs_tuser,
    output logic              o_rs_tlast,

    output logic                     o_stat_valid,
    output status_beat_t             o_stat,
    output logic                     o_overrun,
    output logic         [TAG_W-1:0] o_overrun_tag,
    output logic                     o_forced,
    output logic                     o_busy,

    output logic        o_erase_valid,
    output erase_stat_t o_erase,

    input  logic               i_sv_start,
    input  logic               i_sv_stop,
    output logic               o_ss_tvalid,
    input  logic               i_ss_tready,
    output logic [SERVO_W-1:0] o_ss_tdata,
    output logic               o_ss_tlast,
    output logic [       15:0] o_servo_drop,
    output logic [       15:0] o_servo_miss,
    output logic [       15:0] o_servo_trunc
);

  // Report the whole pool as free
  assign o_credit      = CREDIT_W'(i_credit_cap);

  // Keep every stream and event idle
  assign o_wb_valid    = 1'b0;
  assign o_wb_set      = '0;
  assign o_wb_row      = '0;
  assign o_wb_data     = '0;
  assign o_rec_rdata   = '0;
  assign o_rec_error   = 1'b1;
  assign o_rs_tvalid   = 1'b0;
  assign o_rs_tdata    = '0;
  assign o_rs_tuser    = 1'b0;
  assign o_rs_tlast    = 1'b0;
  assign o_stat_valid  = 1'b0;
  assign o_stat        = '0;
  assign o_overrun     = 1'b0;
  assign o_overrun_tag = '0;
  assign o_forced      = 1'b0;
  assign o_busy        = 1'b0;
  assign o_erase_valid = 1'b0;
  assign o_erase       = '0;
  assign o_ss_tvalid   = 1'b0;
  assign o_ss_tdata    = '0;
  assign o_ss_tlast    = 1'b0;
  assign o_servo_drop  = '0;
  assign o_servo_miss  = '0;
  assign o_servo_trunc = '0;

endmodule
