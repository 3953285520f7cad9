// Soft detector

module mk_det
  import mk_pkg::*;
  import mk_det_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Equalized beat
    input logic                              i_valid,
    input logic                              i_start,
    input logic                              i_stop,
    input logic       [LANES-1:0][ EQ_W-1:0] i_y,
    input logic       [LANES-1:0]            i_erase,
    input logic       [LANES-1:0][LLR_W-1:0] i_apriori,
    input det_param_t                        i_param,

    // Extrinsic LLRs, a fixed latency later
    output logic                        o_valid,
    output logic                        o_start,
    output logic                        o_stop,
    output logic [LANES-1:0][LLR_W-1:0] o_llr
);

  localparam int WORD_W = $bits(det_word_t);

  // Schedule
  logic alive;
  logic [CNT_W-1:0] edge_index;
  logic [CNT_W-1:0] edge_nxt;
  logic beat_valid;
  logic out_first;
  logic [SUB_W-1:0] out_sub;

  // Branch metric store
  det_word_t bm_word;
  logic [SUBS-1:0] write;
  logic [SUBS-1:0][STORE_ADDR_W-1:0] write_addr;
  logic [SUBS-1:0] read;
  logic [SUBS-1:0][STORE_ADDR_W-1:0] read_addr;
  logic [SUBS-1:0][WORD_W-1:0] read_data;

  // Output
  logic [SUBS-1:0][SEG_BITS-1:0][LLR_W-1:0] segment_llr;
  logic [SEG_SLOTS-1:1][LANES-1:0][LLR_W-1:0] out_hold_r;
  logic [LATENCY-1:0] valid_r;
  logic [LATENCY-1:0] start_r;
  logic [LATENCY-1:0] stop_r;

  // Slot count and store schedule
  mk_det_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_alive     (alive),
      .o_edge      (edge_index),
      .o_edge_nxt  (edge_nxt),
      .o_write     (write),
      .o_write_addr(write_addr),
      .o_read      (read),
      .o_read_addr (read_addr),
      .o_out_first (out_first),
      .o_out_sub   (out_sub)
  );

  assign beat_valid = alive && i_valid;

  // Branch metrics
  mk_det_bmu u_bmu (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (beat_valid),
      .i_start  (i_start),
      .i_stop   (i_stop),
      .i_y      (i_y),
      .i_erase  (i_erase),
      .i_apriori(i_apriori),
      .i_param  (i_param),
      .o_word   (bm_word)
  );

  // One store per sub-detector, holding every eighth segment
  for (genvar r = 0; r < SUBS; r++) begin : g_store
    mk_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(STORE_DEPTH)
    ) u_store (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (write[r] && i_rst_n),
        .i_waddr(write_addr[r]),
        .i_wdata(bm_word),
        .i_re   (read[r] && i_rst_n),
        .i_raddr(read_addr[r]),
        .o_rdata(read_data[r])
    );
  end

  // Sub-detectors
  for (genvar j = 0; j < SUBS; j++) begin : g_sub
    mk_det_sub #(
        .SUB(j)
    ) u_sub (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_edge_nxt (edge_nxt),
        .i_word_own (read_data[j]),
        .i_word_prev(read_data[(j+SUBS-1)%SUBS]),
        .i_word_next(read_data[(j+1)%SUBS]),
        .o_llr      (segment_llr[j])
    );
  end

  // Delay the beat markers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      start_r <= '0;
      stop_r  <= '0;
    end else begin
      valid_r <= {valid_r[LATENCY-2:0], beat_valid};
      start_r <= {start_r[LATENCY-2:0], beat_valid && i_start};
      stop_r  <= {stop_r[LATENCY-2:0], beat_valid && i_stop};
    end
  end

  // Emit each finished segment one slot per cycle
  always_ff @(posedge i_clk) begin
    if (out_first) begin
      out_hold_r <= segment_llr[out_sub][SEG_BITS-1:LANES];
    end else begin
      out_hold_r <= {out_hold_r[SEG_SLOTS-1], out_hold_r[SEG_SLOTS-1:2]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
      o_start <= 1'b0;
      o_stop  <= 1'b0;
      o_llr   <= '0;
    end else begin
      o_valid <= valid_r[LATENCY-1];
      o_start <= start_r[LATENCY-1];
      o_stop  <= stop_r[LATENCY-1];
      if (!valid_r[LATENCY-1]) begin
        o_llr <= '0;
      end else if (out_first) begin
        o_llr <= segment_llr[out_sub][LANES-1:0];
      end else begin
        o_llr <= out_hold_r[1];
      end
    end
  end

`ifndef SYNTHESIS
  // The schedule puts every segment on the outputs at the stated latency
  initial begin
    assert (BMU_DEPTH + OUT_DELAY == LATENCY);
  end

  // Check the metric spread once every unit has started from a clean window
  logic settled_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= 1'b0;
    end else if (edge_index == CNT_W'(LATENCY - 1)) begin
      settled_r <= 1'b1;
    end
  end

  for (genvar j = 0; j < SUBS; j++) begin : g_check
    a_alpha_spread :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !settled_r) pm_spread_ok(
        g_sub[j].u_sub.alpha_step_f
    ));
    a_beta_spread :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !settled_r) pm_spread_ok(
        g_sub[j].u_sub.beta_step_b
    ));
  end
`endif

endmodule
