// LDPC read issue and iteration control

// Checks run in simulation and in the formal build, which defines SYNTHESIS
`ifndef MK_LDPC_CHECKS
`ifndef SYNTHESIS
`define MK_LDPC_CHECKS
`elsif FORMAL
`define MK_LDPC_CHECKS
`endif
`endif

module mk_ldpc_ctrl
  import mk_pkg::LAYER_W, mk_pkg::NNZ_W, mk_pkg::COL_W;
  import mk_ldpc_pkg::*;
#(
    parameter int MB_MAX = 24,
    parameter int NNZ_MAX = 768,
    localparam int ENTRY_ADDR_W = $clog2(NNZ_MAX)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_start,
    input  logic                           i_resume,
    input  logic        [      ITER_W-1:0] i_iter_limit,
    input  logic                           i_abort,
    input  logic        [     LAYER_W-1:0] i_code_mb,
    // Code store ports
    input  logic                           i_code_we,
    input  logic        [ENTRY_ADDR_W-1:0] i_code_waddr,
    input  code_entry_t                    i_code_wentry,
    output logic        [ENTRY_ADDR_W-1:0] o_code_raddr,
    input  code_entry_t                    i_ahead,
    // Column of the entry at the list pointer in the next cycle, and the run flag of the next cycle
    output logic        [       COL_W-1:0] o_column_nxt,
    output logic                           o_run_nxt,
    // Read issue
    input  logic                           i_ready,
    output logic                           o_issue,
    output read_side_t                     o_issue_side,
    // Write phase
    input  logic                           i_transfer,
    input  logic        [       POS_W-1:0] i_transfer_pos,
    input  logic                           i_transfer_iteration_end,
    input  logic        [     LAYER_W-1:0] i_transfer_layer,
    input  logic        [       NNZ_W-1:0] i_transfer_entry,
    input  logic                           i_transfer_nxt,
    output logic                           o_fifo_re,
    output logic                           o_fifo_re_nxt,
    output logic        [       POS_W-1:0] o_w0_pos,
    output logic        [       NNZ_W-1:0] o_w0_entry,
    output logic                           o_w0_last,
    output logic                           o_w0_iteration_end,
    output logic        [     LAYER_W-1:0] o_w0_layer,
    // Stop decision
    input  logic                           i_w1_valid,
    input  logic                           i_layer_end,
    input  logic                           i_iteration_end,
    input  logic                           i_layer_satisfied,
    input  logic                           i_layer_flipped,
    input  logic                           i_msg_we,
    input  logic        [     LAYER_W-1:0] i_msg_layer,
    output logic                           o_squash,
    output logic                           o_squash_nxt,
    // Drain
    input  logic                           i_pipe_empty,
    output logic                           o_busy,
    output logic                           o_done,
    output logic                           o_abort_done,
    output logic        [      ITER_W-1:0] o_iterations,
    output logic                           o_converged
);

  // Run state
  logic                           run_r;
  logic                           run_nxt;
  logic                           stop_r;
  logic                           stop_nxt;
  logic                           abort_r;
  logic                           abort_nxt;
  logic        [      ITER_W-1:0] limit_r;
  logic        [     LAYER_W-1:0] mb_r;
  logic                           start_ok;

  // Issue state
  code_entry_t                    entry_r;
  code_entry_t                    entry_nxt;
  code_entry_t                    first_entry_r;
  logic        [ENTRY_ADDR_W-1:0] ptr_r;
  logic        [ENTRY_ADDR_W-1:0] ptr_nxt;
  logic        [     LAYER_W-1:0] layer_r;
  logic        [     LAYER_W-1:0] layer_nxt;
  logic        [       POS_W-1:0] pos_r;
  logic        [       POS_W-1:0] pos_nxt;
  logic        [        ITER_W:0] round_r;
  logic        [        ITER_W:0] round_nxt;
  logic        [       POS_W-1:0] gap_r;
  logic        [       POS_W-1:0] gap_nxt;
  logic                           layer_start;
  logic                           iteration_end;
  logic                           may_read;

  // Write phase state
  logic        [       POS_W-1:0] remain_r;
  logic        [       POS_W-1:0] remain_nxt;
  logic        [       POS_W-1:0] wpos_r;
  logic        [       POS_W-1:0] wpos_nxt;
  logic                           wend_r;
  logic                           wend_nxt;
  logic        [     LAYER_W-1:0] wlayer_r;
  logic        [     LAYER_W-1:0] wlayer_nxt;
  logic        [       NNZ_W-1:0] wentry_r;
  logic        [       NNZ_W-1:0] wentry_nxt;
  logic        [       NNZ_W-1:0] first_wentry;
  logic        [      MB_MAX-1:0] kept_r;
  logic        [      MB_MAX-1:0] kept_nxt;

  // Stop rule state
  logic        [     LAYER_W-1:0] streak_r;
  logic        [     LAYER_W-1:0] streak_nxt;
  logic                           streak_full;
  logic                           single_layer;
  logic                           at_limit;
  logic        [      ITER_W-1:0] iterations_r;
  logic        [      ITER_W-1:0] iterations_nxt;
  logic                           converged_r;
  logic                           converged_nxt;
  logic                           live;
  logic                           empty;
  logic                           done_nxt;
  logic                           done_r;
  logic                           abort_done_nxt;
  logic                           abort_done_r;

  // Step an entry index, wrapping at the end of the store
  function automatic logic [ENTRY_ADDR_W-1:0] entry_after(input logic [ENTRY_ADDR_W-1:0] index);
    return (int'(index) == NNZ_MAX - 1) ? '0 : index + ENTRY_ADDR_W'(1);
  endfunction

  assign start_ok = i_start && !run_r && !abort_r && !i_abort;

  // Decide whether the next entry may be read
  assign layer_start = (pos_r == '0);
  assign iteration_end = entry_r.last && (layer_r == mb_r - LAYER_W'(1));
  assign may_read = run_r && (round_r <= {1'b0, limit_r}) &&
      (!layer_start || (!stop_r && !abort_r)) && (!entry_r.last || (gap_r == '0));
  assign o_issue = may_read && i_ready;

  always_comb begin
    o_issue_side.valid = o_issue;
    o_issue_side.first = layer_start;
    o_issue_side.last = entry_r.last;
    o_issue_side.iteration_end = iteration_end;
    o_issue_side.no_message = !kept_r[layer_r];
    o_issue_side.pos = pos_r;
    o_issue_side.layer = layer_r;
    o_issue_side.entry = NNZ_W'(ptr_r);
    o_issue_side.shift = entry_r.shift;
    o_issue_side.column = entry_r.column;
  end

  // Step through the list, wrapping at the end of an iteration
  always_comb begin
    ptr_nxt   = ptr_r;
    layer_nxt = layer_r;
    pos_nxt   = pos_r;
    round_nxt = round_r;
    gap_nxt   = (gap_r != '0) ? gap_r - POS_W'(1) : gap_r;
    if (start_ok) begin
      ptr_nxt   = '0;
      layer_nxt = '0;
      pos_nxt   = '0;
      round_nxt = (ITER_W + 1)'(1);
      gap_nxt   = '0;
    end else if (o_issue) begin
      if (iteration_end) begin
        ptr_nxt   = '0;
        layer_nxt = '0;
        pos_nxt   = '0;
        round_nxt = round_r + (ITER_W + 1)'(1);
      end else if (entry_r.last) begin
        ptr_nxt   = ptr_r + ENTRY_ADDR_W'(1);
        layer_nxt = layer_r + LAYER_W'(1);
        pos_nxt   = '0;
      end else begin
        ptr_nxt = ptr_r + ENTRY_ADDR_W'(1);
        pos_nxt = pos_r + POS_W'(1);
      end
      if (entry_r.last) begin
        gap_nxt = pos_r;
      end
    end
  end

  // Keep the entry at the pointer in a register and read the store one entry ahead of it.
  // Entry 0 has a copy of its own, taken from the write port, because a start may follow a
  // write of it by one cycle and every wrap needs it before the store could return it.
  always_comb begin
    entry_nxt = entry_r;
    o_code_raddr = entry_after(ptr_r);
    if (start_ok || !run_r) begin
      entry_nxt = first_entry_r;
      o_code_raddr = entry_after('0);
    end else if (o_issue && iteration_end) begin
      entry_nxt = first_entry_r;
      o_code_raddr = entry_after('0);
    end else if (o_issue) begin
      entry_nxt = i_ahead;
      o_code_raddr = entry_after(entry_after(ptr_r));
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_code_we && (i_code_waddr == '0)) begin
      first_entry_r <= i_code_wentry;
    end
  end

  always_ff @(posedge i_clk) begin
    entry_r <= entry_nxt;
  end

  assign o_column_nxt = entry_nxt.column;
  assign o_run_nxt = run_nxt;

  // Sequence the write phase of one layer. A layer's entries are consecutive in the list, so the
  // entry of each block follows from the entry of the last block and its position.
  assign first_wentry = i_transfer_entry - NNZ_W'(i_transfer_pos);

  always_comb begin
    remain_nxt = remain_r;
    wpos_nxt = wpos_r;
    wentry_nxt = wentry_r;
    wend_nxt = wend_r;
    wlayer_nxt = wlayer_r;
    o_fifo_re = 1'b0;
    o_w0_pos = wpos_r;
    o_w0_entry = wentry_r;
    o_w0_last = (remain_r == POS_W'(1));
    o_w0_iteration_end = wend_r;
    o_w0_layer = wlayer_r;
    if (i_transfer) begin
      o_fifo_re = 1'b1;
      o_w0_pos = '0;
      o_w0_entry = first_wentry;
      o_w0_last = (i_transfer_pos == '0);
      o_w0_iteration_end = i_transfer_iteration_end;
      o_w0_layer = i_transfer_layer;
      remain_nxt = i_transfer_pos;
      wpos_nxt = POS_W'(1);
      wentry_nxt = first_wentry + NNZ_W'(1);
      wend_nxt = i_transfer_iteration_end;
      wlayer_nxt = i_transfer_layer;
    end else if (remain_r != '0) begin
      o_fifo_re  = 1'b1;
      remain_nxt = remain_r - POS_W'(1);
      wpos_nxt   = wpos_r + POS_W'(1);
      wentry_nxt = wentry_r + NNZ_W'(1);
    end
  end

  // Read the FIFO in the next cycle
  assign o_fifo_re_nxt = i_transfer_nxt || (remain_nxt != '0);

  // Track the layers that hold a kept message
  always_comb begin
    kept_nxt = kept_r;
    if (start_ok && !i_resume) begin
      kept_nxt = '0;
    end else if (i_msg_we) begin
      kept_nxt[i_msg_layer] = 1'b1;
    end
  end

  // Count satisfied layers in a row at the end of every layer written
  assign o_squash = stop_r || abort_r;
  assign o_squash_nxt = stop_nxt || abort_nxt;
  assign live = i_w1_valid && !o_squash;
  assign streak_full = (streak_r + LAYER_W'(1) == mb_r);
  assign single_layer = (mb_r == LAYER_W'(1));
  assign at_limit = i_iteration_end && (iterations_r + ITER_W'(1) == limit_r);

  always_comb begin
    streak_nxt = streak_r;
    iterations_nxt = iterations_r;
    converged_nxt = converged_r;
    stop_nxt = stop_r;
    if (start_ok) begin
      streak_nxt = '0;
      iterations_nxt = '0;
      converged_nxt = 1'b0;
      stop_nxt = 1'b0;
    end else if (live && i_layer_end) begin
      if (!i_layer_satisfied) begin
        streak_nxt = '0;
      end else if (i_layer_flipped) begin
        streak_nxt = LAYER_W'(1);
      end else begin
        streak_nxt = streak_r + LAYER_W'(1);
      end
      converged_nxt = i_layer_satisfied && (i_layer_flipped ? single_layer : streak_full);
      stop_nxt = converged_nxt || at_limit;
      if (i_iteration_end || stop_nxt) begin
        iterations_nxt = iterations_r + ITER_W'(1);
      end
    end
  end

  // Finish once nothing is in flight
  assign empty = i_pipe_empty && layer_start && (remain_r == '0) && !i_transfer;
  assign done_nxt = run_r && stop_r && !abort_r && !i_abort && empty;
  assign abort_done_nxt = abort_r && empty;
  assign abort_nxt = i_abort || (abort_r && !abort_done_nxt);

  always_comb begin
    run_nxt = run_r;
    if (start_ok) begin
      run_nxt = 1'b1;
    end else if (done_nxt || abort_done_nxt) begin
      run_nxt = 1'b0;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      stop_r <= 1'b0;
      abort_r <= 1'b0;
      limit_r <= ITER_W'(1);
      mb_r <= LAYER_W'(1);
      ptr_r <= '0;
      layer_r <= '0;
      pos_r <= '0;
      round_r <= '0;
      gap_r <= '0;
      remain_r <= '0;
      wpos_r <= '0;
      wentry_r <= '0;
      wend_r <= 1'b0;
      wlayer_r <= '0;
      kept_r <= '0;
      streak_r <= '0;
      iterations_r <= '0;
      converged_r <= 1'b0;
      done_r <= 1'b0;
      abort_done_r <= 1'b0;
    end else begin
      run_r   <= run_nxt;
      stop_r  <= stop_nxt;
      abort_r <= abort_nxt;
      if (start_ok) begin
        limit_r <= (i_iter_limit == '0) ? ITER_W'(1) : i_iter_limit;
        mb_r <= i_code_mb;
      end
      ptr_r <= ptr_nxt;
      layer_r <= layer_nxt;
      pos_r <= pos_nxt;
      round_r <= round_nxt;
      gap_r <= gap_nxt;
      remain_r <= remain_nxt;
      wpos_r <= wpos_nxt;
      wentry_r <= wentry_nxt;
      wend_r <= wend_nxt;
      wlayer_r <= wlayer_nxt;
      kept_r <= kept_nxt;
      streak_r <= streak_nxt;
      iterations_r <= iterations_nxt;
      converged_r <= converged_nxt;
      done_r <= done_nxt;
      abort_done_r <= abort_done_nxt;
    end
  end

  assign o_busy = run_r;
  assign o_done = done_r;
  assign o_abort_done = abort_done_r;
  assign o_iterations = iterations_r;
  assign o_converged = converged_r;

`ifdef MK_LDPC_CHECKS
  // Write phases of two layers never overlap
  a_write_phase_overlap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_transfer && (remain_r != '0)));
  // Iterations never pass the limit
  a_iteration_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(run_r && (iterations_r > limit_r)));
  // Start only an idle decoder
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && run_r));
  // The streak never passes the layer count
  a_streak_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(streak_r > mb_r));
  // Reach a converged stop inside an iteration and a resumed decode
  c_stop_inside :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      live && i_layer_end && converged_nxt && !i_iteration_end);
  c_resume :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) start_ok && i_resume);
`endif

endmodule
