// Commit unit against a mutant copy

module mk_commit_miter
  import mk_pkg::*;
  import mk_commit_pkg::*;
(
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_job_valid,
    input commit_job_t              i_job,
    input logic                     i_rd_ready,
    input logic                     i_rsp_valid,
    input logic        [WORD_W-1:0] i_rsp_bits,
    input logic        [WORD_W-1:0] i_rsp_signs,
    input logic                     i_rs_tready
);

  logic                          job_ready            [2];
  logic                          rd_valid             [2];
  logic         [WORD_IDX_W-1:0] rd_word              [2];
  logic                          done                 [2];
  status_e                       done_status          [2];
  logic                          stat_valid           [2];
  status_beat_t                  stat                 [2];
  logic                          rs_tvalid            [2];
  logic         [    DATA_W-1:0] rs_tdata             [2];
  logic                          rs_tuser             [2];
  logic                          rs_tlast             [2];
  logic                          first_cycle_r = 1'b1;
  logic                          outputs_match;

  mk_commit u_gold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (i_job_valid),
      .o_job_ready  (job_ready[0]),
      .i_job        (i_job),
      .o_rd_valid   (rd_valid[0]),
      .i_rd_ready   (i_rd_ready),
      .o_rd_word    (rd_word[0]),
      .i_rsp_valid  (i_rsp_valid),
      .i_rsp_bits   (i_rsp_bits),
      .i_rsp_signs  (i_rsp_signs),
      .o_done       (done[0]),
      .o_done_status(done_status[0]),
      .o_stat_valid (stat_valid[0]),
      .o_stat       (stat[0]),
      .o_rs_tvalid  (rs_tvalid[0]),
      .i_rs_tready  (i_rs_tready),
      .o_rs_tdata   (rs_tdata[0]),
      .o_rs_tuser   (rs_tuser[0]),
      .o_rs_tlast   (rs_tlast[0])
  );

  mk_commit_mutant u_mutant (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_job_valid  (i_job_valid),
      .o_job_ready  (job_ready[1]),
      .i_job        (i_job),
      .o_rd_valid   (rd_valid[1]),
      .i_rd_ready   (i_rd_ready),
      .o_rd_word    (rd_word[1]),
      .i_rsp_valid  (i_rsp_valid),
      .i_rsp_bits   (i_rsp_bits),
      .i_rsp_signs  (i_rsp_signs),
      .o_done       (done[1]),
      .o_done_status(done_status[1]),
      .o_stat_valid (stat_valid[1]),
      .o_stat       (stat[1]),
      .o_rs_tvalid  (rs_tvalid[1]),
      .i_rs_tready  (i_rs_tready),
      .o_rs_tdata   (rs_tdata[1]),
      .o_rs_tuser   (rs_tuser[1]),
      .o_rs_tlast   (rs_tlast[1])
  );

  // Start both copies in reset
  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
  end

  // Compare every handshake, and the payload only where it is valid
  always_comb begin
    outputs_match = (job_ready[0] == job_ready[1]) && (rd_valid[0] == rd_valid[1])
        && (done[0] == done[1]) && (stat_valid[0] == stat_valid[1])
        && (rs_tvalid[0] == rs_tvalid[1]);
    if (rd_valid[0] && (rd_word[0] != rd_word[1])) outputs_match = 1'b0;
    if (done[0] && (done_status[0] != done_status[1])) outputs_match = 1'b0;
    if (stat_valid[0] && (stat[0] != stat[1])) outputs_match = 1'b0;
    if (rs_tvalid[0] && ((rs_tdata[0] != rs_tdata[1]) || (rs_tuser[0] != rs_tuser[1])
        || (rs_tlast[0] != rs_tlast[1]))) begin
      outputs_match = 1'b0;
    end
  end

  always_comb begin
    if (!first_cycle_r) begin
      assert (outputs_match);
    end
  end

  // Compare the state of the two copies register by register
  logic state_match;
  logic fifos_match;

  always_comb begin
    state_match = (u_gold.state_r == u_mutant.state_r) && (u_gold.job_r == u_mutant.job_r)
        && (u_gold.req_word_r == u_mutant.req_word_r) && (u_gold.pending_r == u_mutant.pending_r)
        && (u_gold.chunk_r == u_mutant.chunk_r) && (u_gold.part_r == u_mutant.part_r)
        && (u_gold.corrected_r == u_mutant.corrected_r)
        && (u_gold.plain_idx_r == u_mutant.plain_idx_r)
        && (u_gold.crc_good_r == u_mutant.crc_good_r);
    fifos_match = (u_gold.u_rsp.level_r == u_mutant.u_rsp.level_r)
        && (u_gold.u_rsp.rd_ptr_r == u_mutant.u_rsp.rd_ptr_r)
        && (u_gold.u_rsp.wr_ptr_r == u_mutant.u_rsp.wr_ptr_r)
        && (u_gold.u_out.level_r == u_mutant.u_out.level_r)
        && (u_gold.u_out.rd_ptr_r == u_mutant.u_out.rd_ptr_r)
        && (u_gold.u_out.wr_ptr_r == u_mutant.u_out.wr_ptr_r);
    for (int i = 0; i < 4; i++) begin
      if (u_gold.u_rsp.mem_r[i] != u_mutant.u_rsp.mem_r[i]) fifos_match = 1'b0;
      if (u_gold.u_out.mem_r[i] != u_mutant.u_out.mem_r[i]) fifos_match = 1'b0;
    end
  end

  // Both copies power up in the same state, whatever it is
  always_comb begin
    if (first_cycle_r) begin
      assume (state_match && fifos_match && (u_gold.req_done_r == u_mutant.req_done_r));
    end
  end

  // Feed the scrambler and CRC stand-ins of both copies equal inputs in every cycle, and give
  // them equal outputs in return
  logic blocks_fed_equal;

  always_comb begin
    blocks_fed_equal = (u_gold.u_descramble.i_load == u_mutant.u_descramble.i_load)
        && (u_gold.u_descramble.i_seed == u_mutant.u_descramble.i_seed)
        && (u_gold.u_descramble.i_valid == u_mutant.u_descramble.i_valid)
        && (u_gold.u_descramble.i_data == u_mutant.u_descramble.i_data)
        && (u_gold.u_crc.i_init == u_mutant.u_crc.i_init)
        && (u_gold.u_crc.i_valid == u_mutant.u_crc.i_valid)
        && (u_gold.u_crc.i_data == u_mutant.u_crc.i_data);
    assume ((u_gold.u_descramble.o_valid == u_mutant.u_descramble.o_valid)
        && (u_gold.u_descramble.o_data == u_mutant.u_descramble.o_data)
        && (u_gold.u_crc.crc_r == u_mutant.u_crc.crc_r));
    assert (blocks_fed_equal);
  end

  // Helper invariant for M24: the copies differ at most in req_done_r, and only while idle
  always_comb begin
    assert (state_match && fifos_match
        && ((u_gold.state_r == 2'd0) || (u_gold.req_done_r == u_mutant.req_done_r)));
  end

endmodule
