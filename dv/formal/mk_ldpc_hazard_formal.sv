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
    input logic [  COL_W-1:0] i_code_nb,
    input logic               i_load_valid,
    input logic [  COL_W-1:0] i_load_column,
    input logic [Z*LLR_W-1:0] i_load_llr,
    input logic               i_start,
    input logic [ ITER_W-1:0] i_iter_limit,
    input logic               i_abort,
    input logic               i_hd_re,
    input logic [  COL_W-1:0] i_hd_column
);

  (* anyconst *) logic [LAYER_W-1:0] code_mb;

  logic busy;
  logic done;
  logic converged;
  logic [ITER_W-1:0] iterations;
  logic abort_done;
  logic hd_valid;
  logic [Z-1:0] hd_data;
  logic started_r = 1'b0;
  logic [NNZ_MAX-1:0] written_r = '0;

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
      .o_hd_data    (hd_data)
  );

  // Start from reset, and decode only once every code entry is written
  always @(posedge i_clk) begin
    started_r <= 1'b1;
    if (i_code_we) written_r[i_code_addr[1:0]] <= 1'b1;
  end

  always @(*) begin
    if (!started_r) assume (!i_rst_n);
  end

  // Legal codes and the port rules of the decoder
  always @(*) begin
    assume ((code_mb >= LAYER_W'(1)) && (code_mb <= LAYER_W'(MB_MAX)));
    assume (!(i_code_we && (busy || i_start)));
    assume (!(i_code_we && (i_code_entry[COL_W-1:2] != '0)));
    assume (!(i_code_we && (i_code_addr[1:0] == 2'd3) && !i_code_entry[16]));
    assume (!(i_load_valid && (busy || i_start)));
    assume (!(i_hd_re && busy));
    assume (!(i_start && busy));
    assume (!(i_start && (written_r != '1)));
  end

  // Reach the end of a decode and of an abort
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      cover (done);
      cover (abort_done);
    end
  end

endmodule
