// LDPC hazard proof harness

module mk_ldpc_hazard_formal
  import mk_pkg::LLR_W, mk_pkg::COL_W, mk_pkg::LAYER_W, mk_pkg::NNZ_W;
  import mk_ldpc_pkg::*;
#(
    parameter int Z = 4,
    parameter int NB_MAX = 4,
    parameter int MB_MAX = 4,
    parameter int NNZ_MAX = 4,
    parameter int DEG_MAX = 4
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_code_we,
    input logic [  NNZ_W-1:0] i_code_addr,
    input logic [ENTRY_W-1:0] i_code_entry,
    input logic [LAYER_W-1:0] i_code_mb,
    input logic [  COL_W-1:0] i_code_nb,
    input logic               i_load_valid,
    input logic [  COL_W-1:0] i_load_column,
    input logic [Z*LLR_W-1:0] i_load_llr,
    input logic               i_start,
    input logic               i_resume,
    input logic [ ITER_W-1:0] i_iter_limit,
    input logic               i_abort,
    input logic               i_hd_re,
    input logic [  COL_W-1:0] i_hd_column,
    input logic               i_app_re,
    input logic [  COL_W-1:0] i_app_column,
    input logic               i_app_we,
    input logic [  COL_W-1:0] i_app_wcolumn,
    input logic [Z*APP_W-1:0] i_app_wdata
);

  logic [LAYER_W-1:0] code_mb;
  logic [LAYER_W-1:0] code_mb_r;
  logic [COL_W-1:0] code_nb_r;

  logic busy;
  logic done;
  logic converged;
  logic [ITER_W-1:0] iterations;
  logic abort_done;
  logic hd_valid;
  logic [Z-1:0] hd_data;
  logic app_valid;
  logic [Z*APP_W-1:0] app_data;
  logic started_r = 1'b0;
  logic [NNZ_MAX-1:0] written_r = '0;
  logic [NB_MAX-1:0] loaded_r = '0;
  logic landing_r = 1'b0;
  logic [1:0] landing_column_r;
  logic resumable_r = 1'b0;
  logic [Z-1:0] wdata_low;

  mk_ldpc #(
      .Z        (Z),
      .NB_MAX   (NB_MAX),
      .MB_MAX   (MB_MAX),
      .NNZ_MAX  (NNZ_MAX),
      .DEG_MAX  (DEG_MAX),
      .INFO_BITS(6)
  ) u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_code_we    (i_code_we),
      .i_code_addr  (i_code_addr),
      .i_code_entry (i_code_entry),
      .i_code_mb    (code_mb),
      .i_code_nb    (i_code_nb),
      .i_load_valid (i_load_valid),
      .i_load_column(i_load_column),
      .i_load_llr   (i_load_llr),
      .i_start      (i_start),
      .i_resume     (i_resume),
      .i_iter_limit (i_iter_limit),
      .i_abort      (i_abort),
      .o_busy       (busy),
      .o_done       (done),
      .o_converged  (converged),
      .o_iterations (iterations),
      .o_abort_done (abort_done),
      .i_hd_re      (i_hd_re),
      .i_hd_column  (i_hd_column),
      .o_hd_valid   (hd_valid),
      .o_hd_data    (hd_data),
      .i_app_re     (i_app_re),
      .i_app_column (i_app_column),
      .o_app_valid  (app_valid),
      .o_app_data   (app_data),
      .i_app_we     (i_app_we),
      .i_app_wcolumn(i_app_wcolumn),
      .i_app_wdata  (i_app_wdata)
  );

  // Start from reset, and decode only once every code entry and every column
  // is written, counting a load only when it lands outside reset
  always @(posedge i_clk) begin
    started_r <= 1'b1;
    if (i_code_we) written_r[i_code_addr[1:0]] <= 1'b1;
    landing_r <= i_rst_n && (i_load_valid || i_app_we);
    landing_column_r <= i_app_we ? i_app_wcolumn[1:0] : i_load_column[1:0];
    if (landing_r && i_rst_n) loaded_r[landing_column_r] <= 1'b1;
  end

  // Hold the shape of the one code for the whole run
  assign code_mb = i_code_mb;

  always @(posedge i_clk) begin
    code_mb_r <= i_code_mb;
    code_nb_r <= i_code_nb;
  end

  // Resume only after a decode that ended with done
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      resumable_r <= 1'b0;
    end else if (done) begin
      resumable_r <= 1'b1;
    end else if (i_start || abort_done || i_code_we) begin
      resumable_r <= 1'b0;
    end
  end

  always @(*) begin
    for (int i = 0; i < Z; i++) begin
      wdata_low[i] = (i_app_wdata[i*APP_W+:APP_W] == {1'b1, {(APP_W - 1) {1'b0}}});
    end
  end

  always @(*) begin
    if (!started_r) assume (!i_rst_n);
  end

  // Legal codes and the port rules of the decoder
  always @(*) begin
    assume ((code_mb >= LAYER_W'(1)) && (code_mb <= LAYER_W'(MB_MAX)));
    if (started_r) assume ((code_mb == code_mb_r) && (i_code_nb == code_nb_r));
    assume (!(i_code_we && (busy || i_start)));
    assume (!(i_code_we && (i_code_entry[COL_W-1:2] != '0)));
    assume (!(i_code_we && (i_code_addr[1:0] == 2'd3) && !i_code_entry[16]));
    assume (!(i_load_valid && (busy || i_start)));
    assume (!(i_load_valid && (i_load_column[COL_W-1:2] != '0)));
    assume (!((i_hd_re || i_app_re || i_app_we) && (busy || i_start)));
    assume (!(i_hd_re && i_app_re));
    assume (!(i_app_we && i_load_valid));
    assume (!(i_app_we && ((i_app_wcolumn[COL_W-1:2] != '0) || (wdata_low != '0))));
    assume (!(i_start && busy));
    assume (!(i_start && ((written_r != '1) || (loaded_r != '1))));
    assume (!(i_start && i_resume && !resumable_r && !done));
  end

  // Tie the harness state to the decoder for the induction step: the last code
  // entry closes a layer, the decoder's copy of entry 0 follows the store once
  // it is written, a decode runs only on a written code, and both resume flags
  // agree
  always @(posedge i_clk) begin
    assert (!written_r[NNZ_MAX-1] || u_dut.u_code.g_array.mem_r[NNZ_MAX-1][ENTRY_W-1]);
    assert (!written_r[0] || (u_dut.u_ctrl.first_entry_r == u_dut.u_code.g_array.mem_r[0]));
    if (i_rst_n) assert (!busy || (written_r == '1));
    if (started_r) assert (resumable_r == u_dut.resumable_r);
  end

  // Reach the end of a decode and of an abort
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (done);
      cover (abort_done);
    end
  end

endmodule
