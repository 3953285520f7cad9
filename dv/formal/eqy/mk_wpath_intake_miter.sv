// Write intake against a mutant copy, outputs compared under their valid flags

module mk_wpath_intake_miter
  import mk_pkg::*;
  import mk_wpath_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_start,
    input logic              i_ignore,
    input logic [ TAG_W-1:0] i_tag,
    input logic              i_due,
    input logic              i_kill,
    input logic              i_end,
    input logic              i_ws_tvalid,
    input logic [DATA_W-1:0] i_ws_tdata,
    input logic [ TAG_W-1:0] i_ws_tuser,
    input logic              i_ws_tlast
);

  logic          drop         [2];
  logic          dropped      [2];
  logic          ws_tready    [2];
  logic          word_valid   [2];
  logic          missing      [2];
  logic          status_valid [2];
  write_status_t status       [2];
  logic          busy         [2];
  logic [DATA_W-1:0] word     [2];
  logic          first_cycle_r = 1'b1;

  mk_wpath_intake u_gold (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_ignore      (i_ignore),
      .i_tag         (i_tag),
      .o_drop        (drop[0]),
      .o_dropped     (dropped[0]),
      .i_due         (i_due),
      .i_kill        (i_kill),
      .i_end         (i_end),
      .i_ws_tvalid   (i_ws_tvalid),
      .o_ws_tready   (ws_tready[0]),
      .i_ws_tdata    (i_ws_tdata),
      .i_ws_tuser    (i_ws_tuser),
      .i_ws_tlast    (i_ws_tlast),
      .o_word_valid  (word_valid[0]),
      .o_word        (word[0]),
      .o_missing     (missing[0]),
      .o_status_valid(status_valid[0]),
      .o_status      (status[0]),
      .o_busy        (busy[0])
  );

  mk_wpath_intake_mutant u_mutant (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_ignore      (i_ignore),
      .i_tag         (i_tag),
      .o_drop        (drop[1]),
      .o_dropped     (dropped[1]),
      .i_due         (i_due),
      .i_kill        (i_kill),
      .i_end         (i_end),
      .i_ws_tvalid   (i_ws_tvalid),
      .o_ws_tready   (ws_tready[1]),
      .i_ws_tdata    (i_ws_tdata),
      .i_ws_tuser    (i_ws_tuser),
      .i_ws_tlast    (i_ws_tlast),
      .o_word_valid  (word_valid[1]),
      .o_word        (word[1]),
      .o_missing     (missing[1]),
      .o_status_valid(status_valid[1]),
      .o_status      (status[1]),
      .o_busy        (busy[1])
  );

  // Start both copies in reset
  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
  end

  // Compare every flag always, and each payload only under its valid flag
  logic outputs_match;

  always_comb begin
    outputs_match = (drop[0] == drop[1]) && (dropped[0] == dropped[1])
        && (ws_tready[0] == ws_tready[1]) && (word_valid[0] == word_valid[1])
        && (missing[0] == missing[1]) && (status_valid[0] == status_valid[1])
        && (busy[0] == busy[1]);
    if (word_valid[0] && word[0] != word[1]) outputs_match = 1'b0;
    if (status_valid[0] && status[0] != status[1]) outputs_match = 1'b0;
  end

  always_comb begin
    if (!first_cycle_r) begin
      assert (outputs_match);
    end
  end

  // Compare every register of the two copies but fill_r, the FIFO array included
  logic state_match;

  always_comb begin
    state_match = (u_gold.queue_r == u_mutant.queue_r) && (u_gold.head_r == u_mutant.head_r)
        && (u_gold.tail_r == u_mutant.tail_r) && (u_gold.count_r == u_mutant.count_r)
        && (u_gold.sector_slot_r == u_mutant.sector_slot_r)
        && (u_gold.drops_r == u_mutant.drops_r)
        && (u_gold.first_user_r == u_mutant.first_user_r)
        && (u_gold.beat_r == u_mutant.beat_r) && (u_gold.done_r == u_mutant.done_r)
        && (u_gold.mismatch_r == u_mutant.mismatch_r)
        && (u_gold.length_r == u_mutant.length_r) && (u_gold.wptr_r == u_mutant.wptr_r)
        && (u_gold.rptr_r == u_mutant.rptr_r) && (u_gold.level_r == u_mutant.level_r)
        && (u_gold.due_r == u_mutant.due_r) && (u_gold.ready_r == u_mutant.ready_r)
        && (u_gold.o_word_valid == u_mutant.o_word_valid)
        && (u_gold.o_missing == u_mutant.o_missing)
        && (u_gold.o_status_valid == u_mutant.o_status_valid)
        && (u_gold.o_status == u_mutant.o_status) && (u_gold.o_busy == u_mutant.o_busy)
        && (u_gold.u_fifo.read_r == u_mutant.u_fifo.read_r)
        && (u_gold.u_fifo.g_array.word_r == u_mutant.u_fifo.g_array.word_r);
    for (int i = 0; i < FIFO_DEPTH; i++) begin
      if (u_gold.u_fifo.g_array.mem_r[i] != u_mutant.u_fifo.g_array.mem_r[i]) state_match = 1'b0;
    end
  end

  // Both copies power up in the same state, whatever it is
  always_comb begin
    if (first_cycle_r) begin
      assume (state_match && (u_gold.fill_r == u_mutant.fill_r));
    end
  end

  // Helper invariant: the copies differ at most in fill_r, and only while no word is valid
  always_comb begin
    assert (state_match && ((u_gold.fill_r == u_mutant.fill_r) || !u_gold.o_word_valid));
  end

endmodule
