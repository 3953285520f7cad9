// Engine submodule stand-ins for the engine miter

// Every output is a register loaded from an undriven net, so the solver picks it freely in every
// cycle. The miter requires both copies to feed each stand-in equal inputs in every cycle and then
// assumes equal outputs, which the real modules, being the same logic on the same inputs, would
// give. This keeps the decoder, the detector pass and the RAMs out of the proof.
module mk_ram_1r1w #(
    parameter  int WIDTH  = 64,
    parameter  int DEPTH  = 256,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] rdata_free;
  logic [2*ADDR_W+WIDTH+2:0] fed;

  assign fed = {i_rst_n, i_we, i_waddr, i_wdata, i_re, i_raddr};

  always_ff @(posedge i_clk) begin
    o_rdata <= rdata_free;
  end

endmodule

module mk_engine_pass
  import mk_pkg::*;
  import mk_engine_pkg::*;
  import mk_det_pkg::det_param_t;
  import mk_ldpc_pkg::APP_W;
#(
    parameter  int READERS       = 1,
    parameter  int Z             = 256,
    parameter  int TAPS          = 16,
    parameter  int TAP_W         = 12,
    localparam int SAMPLE_WORD_W = READERS * LANES * SAMPLE_W + LANES,
    localparam int SAMPLE_ADDR_W = $clog2(PASS_BEATS_MAX)
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic                                          i_active,
    input  logic                                          i_abort,
    input  logic       [PASS_CNT_W-1:0]                   i_count,
    input  logic       [    BEAT_W-1:0]                   i_beats,
    input  logic       [     COL_W-1:0]                   i_info_columns,
    input  logic                                          i_from_samples,
    input  logic       [           1:0]                   i_erase_mode,
    input  logic       [          15:0]                   i_erase_start,
    input  logic       [          15:0]                   i_erase_length,
    input  logic       [   READERS-1:0][TAPS-1:0][TAP_W-1:0] i_taps,
    input  det_param_t                                    i_det_param,
    output logic                                          o_srd_valid,
    output logic       [SAMPLE_ADDR_W-1:0]                o_srd_addr,
    input  logic       [SAMPLE_WORD_W-1:0]                i_srd_data,
    output logic                                          o_app_re,
    output logic       [     COL_W-1:0]                   o_app_column,
    input  logic       [         Z-1:0][APP_W-1:0]        i_app_data,
    output logic                                          o_ch_re,
    output logic       [     COL_W-1:0]                   o_ch_column,
    input  logic       [         Z-1:0][LLR_W-1:0]        i_ch_data,
    output logic                                          o_ext_we,
    output logic       [EXT_ADDR_W-1:0]                   o_ext_addr,
    output logic       [         Z-1:0][EXT_W-1:0]        o_ext_data,
    output logic                                          o_det_valid,
    output logic       [     LANES-1:0][LLR_W-1:0]        o_det_llr,
    output logic                                          o_pipe_busy
);

  typedef struct packed {
    logic                            srd_valid;
    logic [SAMPLE_ADDR_W-1:0]        srd_addr;
    logic                            app_re;
    logic [COL_W-1:0]                app_column;
    logic                            ch_re;
    logic [COL_W-1:0]                ch_column;
    logic                            ext_we;
    logic [EXT_ADDR_W-1:0]           ext_addr;
    logic [Z-1:0][EXT_W-1:0]         ext_data;
    logic                            det_valid;
    logic [LANES-1:0][LLR_W-1:0]     det_llr;
    logic                            pipe_busy;
  } outputs_t;

  outputs_t out_free;
  outputs_t out_r;
  logic [$bits(i_taps)+$bits(i_det_param)+$bits(i_srd_data)+$bits(i_app_data)+$bits(i_ch_data)
      +PASS_CNT_W+BEAT_W+COL_W+37:0] fed;

  assign fed = {
    i_rst_n,
    i_active,
    i_abort,
    i_count,
    i_beats,
    i_info_columns,
    i_from_samples,
    i_erase_mode,
    i_erase_start,
    i_erase_length,
    i_taps,
    i_det_param,
    i_srd_data,
    i_app_data,
    i_ch_data
  };

  always_ff @(posedge i_clk) begin
    out_r <= out_free;
  end

  assign o_srd_valid  = out_r.srd_valid;
  assign o_srd_addr   = out_r.srd_addr;
  assign o_app_re     = out_r.app_re;
  assign o_app_column = out_r.app_column;
  assign o_ch_re      = out_r.ch_re;
  assign o_ch_column  = out_r.ch_column;
  assign o_ext_we     = out_r.ext_we;
  assign o_ext_addr   = out_r.ext_addr;
  assign o_ext_data   = out_r.ext_data;
  assign o_det_valid  = out_r.det_valid;
  assign o_det_llr    = out_r.det_llr;
  assign o_pipe_busy  = out_r.pipe_busy;

endmodule

module mk_engine_update
  import mk_pkg::*;
  import mk_engine_pkg::*;
  import mk_ldpc_pkg::APP_W;
#(
    parameter int Z = 256
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_active,
    input  logic [PASS_CNT_W-1:0]               i_count,
    input  logic [    BEAT_W-1:0]               i_beats,
    input  logic [     COL_W-1:0]               i_info_columns,
    input  logic                                i_from_samples,
    input  logic                                i_det_valid,
    input  logic [     LANES-1:0][LLR_W-1:0]    i_det_llr,
    output logic                                o_ext_re,
    output logic [EXT_ADDR_W-1:0]               o_ext_addr,
    input  logic [         Z-1:0][EXT_W-1:0]    i_ext_data,
    output logic                                o_app_we,
    output logic [     COL_W-1:0]               o_app_column,
    output logic [         Z-1:0][APP_W-1:0]    o_app_data,
    output logic                                o_load_valid,
    output logic [     COL_W-1:0]               o_load_column,
    output logic [         Z-1:0][LLR_W-1:0]    o_load_llr,
    output logic                                o_ch_we,
    output logic [     COL_W-1:0]               o_ch_column,
    output logic [         Z-1:0][LLR_W-1:0]    o_ch_data
);

  typedef struct packed {
    logic                        ext_re;
    logic [EXT_ADDR_W-1:0]       ext_addr;
    logic                        app_we;
    logic [COL_W-1:0]            app_column;
    logic [Z-1:0][APP_W-1:0]     app_data;
    logic                        load_valid;
    logic [COL_W-1:0]            load_column;
    logic [Z-1:0][LLR_W-1:0]     load_llr;
    logic                        ch_we;
    logic [COL_W-1:0]            ch_column;
    logic [Z-1:0][LLR_W-1:0]     ch_data;
  } outputs_t;

  outputs_t out_free;
  outputs_t out_r;
  logic [$bits(i_det_llr)+$bits(i_ext_data)+PASS_CNT_W+BEAT_W+COL_W+3:0] fed;

  assign fed = {
    i_rst_n,
    i_active,
    i_count,
    i_beats,
    i_info_columns,
    i_from_samples,
    i_det_valid,
    i_det_llr,
    i_ext_data
  };

  always_ff @(posedge i_clk) begin
    out_r <= out_free;
  end

  assign o_ext_re      = out_r.ext_re;
  assign o_ext_addr    = out_r.ext_addr;
  assign o_app_we      = out_r.app_we;
  assign o_app_column  = out_r.app_column;
  assign o_app_data    = out_r.app_data;
  assign o_load_valid  = out_r.load_valid;
  assign o_load_column = out_r.load_column;
  assign o_load_llr    = out_r.load_llr;
  assign o_ch_we       = out_r.ch_we;
  assign o_ch_column   = out_r.ch_column;
  assign o_ch_data     = out_r.ch_data;

endmodule

module mk_ldpc
  import mk_pkg::LLR_W, mk_pkg::COL_W, mk_pkg::SHIFT_W, mk_pkg::LAYER_W, mk_pkg::NNZ_W;
  import mk_pkg::PAYLOAD_BITS;
  import mk_ldpc_pkg::*;
#(
    parameter int Z = 256,
    parameter int NB_MAX = 152,
    parameter int MB_MAX = 24,
    parameter int NNZ_MAX = 768,
    parameter int DEG_MAX = 64,
    parameter int INFO_BITS = PAYLOAD_BITS
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_code_we,
    input  logic [  NNZ_W-1:0] i_code_addr,
    input  logic [ENTRY_W-1:0] i_code_entry,
    input  logic [LAYER_W-1:0] i_code_mb,
    input  logic [  COL_W-1:0] i_code_nb,
    input  logic               i_load_valid,
    input  logic [  COL_W-1:0] i_load_column,
    input  logic [Z*LLR_W-1:0] i_load_llr,
    input  logic               i_start,
    input  logic               i_resume,
    input  logic [ ITER_W-1:0] i_iter_limit,
    input  logic               i_abort,
    output logic               o_busy,
    output logic               o_done,
    output logic               o_converged,
    output logic [ ITER_W-1:0] o_iterations,
    output logic               o_abort_done,
    input  logic               i_hd_re,
    input  logic [  COL_W-1:0] i_hd_column,
    output logic               o_hd_valid,
    output logic [      Z-1:0] o_hd_data,
    input  logic               i_app_re,
    input  logic [  COL_W-1:0] i_app_column,
    output logic               o_app_valid,
    output logic [Z*APP_W-1:0] o_app_data,
    input  logic               i_app_we,
    input  logic [  COL_W-1:0] i_app_wcolumn,
    input  logic [Z*APP_W-1:0] i_app_wdata
);

  typedef struct packed {
    logic               busy;
    logic               done;
    logic               converged;
    logic [ITER_W-1:0]  iterations;
    logic               abort_done;
    logic               hd_valid;
    logic [Z-1:0]       hd_data;
    logic               app_valid;
    logic [Z*APP_W-1:0] app_data;
  } outputs_t;

  outputs_t out_free;
  outputs_t out_r;
  logic [NNZ_W+ENTRY_W+LAYER_W+5*COL_W+Z*LLR_W+ITER_W+Z*APP_W+8:0] fed;

  assign fed = {
    i_rst_n,
    i_code_we,
    i_code_addr,
    i_code_entry,
    i_code_mb,
    i_code_nb,
    i_load_valid,
    i_load_column,
    i_load_llr,
    i_start,
    i_resume,
    i_iter_limit,
    i_abort,
    i_hd_re,
    i_hd_column,
    i_app_re,
    i_app_column,
    i_app_we,
    i_app_wcolumn,
    i_app_wdata
  };

  always_ff @(posedge i_clk) begin
    out_r <= out_free;
  end

  assign o_busy       = out_r.busy;
  assign o_done       = out_r.done;
  assign o_converged  = out_r.converged;
  assign o_iterations = out_r.iterations;
  assign o_abort_done = out_r.abort_done;
  assign o_hd_valid   = out_r.hd_valid;
  assign o_hd_data    = out_r.hd_data;
  assign o_app_valid  = out_r.app_valid;
  assign o_app_data   = out_r.app_data;

endmodule
