// Write stream intake

module mk_wpath_intake
  import mk_pkg::*;
  import mk_wpath_pkg::*;
#(
    parameter int BEATS = DATA_BEATS,
    parameter int DEPTH = FIFO_DEPTH,
    parameter int GATES = QUEUE_DEPTH,
    parameter int DROPS = DROPS_MAX
) (
    input logic i_clk,
    input logic i_rst_n,

    // Gate events
    input  logic             i_start,
    input  logic             i_ignore,
    input  logic [TAG_W-1:0] i_tag,
    output logic             o_drop,
    output logic             o_dropped,

    // Sector events
    input logic i_due,
    input logic i_kill,
    input logic i_end,

    // Write stream
    input  logic              i_ws_tvalid,
    output logic              o_ws_tready,
    input  logic [DATA_W-1:0] i_ws_tdata,
    input  logic [ TAG_W-1:0] i_ws_tuser,
    input  logic              i_ws_tlast,

    // Due word, one cycle after it is due
    output logic              o_word_valid,
    output logic [DATA_W-1:0] o_word,
    output logic              o_missing,

    // Status and busy
    output logic          o_status_valid,
    output write_status_t o_status,
    output logic          o_busy
);

  localparam int BEAT_CNT_W = $clog2(BEATS) + 1;
  localparam int FIFO_PTR_W = $clog2(DEPTH);
  localparam int QUEUE_PTR_W = $clog2(GATES);
  localparam logic [BEAT_CNT_W-1:0] LAST_BEAT = BEAT_CNT_W'(BEATS - 1);
  localparam logic [BEAT_CNT_W-1:0] PAST_BEAT = BEAT_CNT_W'(BEATS);
  localparam int DROP_CNT_W = $clog2(DROPS + 1);
  localparam logic [DROP_CNT_W-1:0] DROPS_FULL = DROP_CNT_W'(DROPS);

  // Gate queue
  gate_t [      GATES-1:0] queue_r;
  gate_t [      GATES-1:0] queue_nxt;
  logic  [QUEUE_PTR_W-1:0] head_r;
  logic  [QUEUE_PTR_W-1:0] head_nxt;
  logic  [QUEUE_PTR_W-1:0] tail_r;
  logic  [  QUEUE_PTR_W:0] count_r;
  logic  [  QUEUE_PTR_W:0] count_nxt;
  logic  [QUEUE_PTR_W-1:0] sector_slot_r;
  gate_t                   head;
  logic                    has_head;
  logic                    head_live;
  logic                    head_live_nxt;
  logic                    gate_event;
  logic                    start;
  logic                    push_gate;
  logic                    complete;
  logic                    complete_gate;

  // Dropped gates, which follow every queued gate
  logic  [ DROP_CNT_W-1:0] drops_r;
  logic  [ DROP_CNT_W-1:0] drops_nxt;
  logic  [ DROP_CNT_W-1:0] drops_held;
  logic                    drop_head;
  logic                    complete_drop;
  logic                    queue_full;
  logic                    drop;
  logic                    lost;
  logic  [      TAG_W-1:0] first_user_r;

  // Head packet
  logic  [ BEAT_CNT_W-1:0] beat_r;
  logic                    done_r;
  logic                    done_nxt;
  logic                    mismatch_r;
  logic                    length_r;
  logic                    take;

  // FIFO and due words
  logic  [ FIFO_PTR_W-1:0] wptr_r;
  logic  [ FIFO_PTR_W-1:0] rptr_r;
  logic  [   FIFO_PTR_W:0] level_r;
  logic  [   FIFO_PTR_W:0] level_nxt;
  logic  [ BEAT_CNT_W-1:0] due_r;
  logic  [ BEAT_CNT_W-1:0] due_nxt;
  logic                    push_word;
  logic                    on_time;
  logic                    pop_word;
  logic                    underrun;
  logic                    ready_r;
  logic                    fill_r;
  logic  [     DATA_W-1:0] fifo_data;

  assign head          = queue_r[head_r];
  assign has_head      = (count_r != '0);
  assign head_live     = has_head && !head.refused && !head.ended;
  assign take          = i_ws_tvalid && ready_r;
  assign complete_gate = has_head && done_r && (head.refused || head.ended);
  assign gate_event    = i_start || i_ignore;

  // Serve dropped gates once the queue is empty
  assign drop_head     = !has_head && (drops_r != '0);
  assign complete_drop = drop_head && done_r;
  assign complete      = complete_gate || complete_drop;

  // Drop a gate that finds the queue full or a dropped gate still waiting, which keeps the
  // dropped gates behind every queued one. Lose it when the counter is full.
  assign queue_full    = (count_r == (QUEUE_PTR_W + 1)'(GATES)) && !complete_gate;
  assign drops_held    = drops_r - DROP_CNT_W'(complete_drop);
  assign drop          = gate_event && (queue_full || (drops_held != '0));
  assign lost          = drop && (drops_held == DROPS_FULL);
  assign push_gate     = gate_event && !drop;
  assign start         = i_start && !drop;
  assign drops_nxt     = drops_held + DROP_CNT_W'(drop && !lost);
  assign o_drop        = drop;

  // Decide the due word
  assign pop_word      = i_due && (level_r != '0);
  assign underrun      = i_due && (level_r == '0) && !(head_live && done_r);
  assign due_nxt       = due_r + BEAT_CNT_W'(i_due);

  // Keep on-time beats of the sector being written. The test equals beat_r >= due_r + i_due
  // without the adder on the due path.
  assign on_time       = (beat_r > due_r) || ((beat_r == due_r) && !i_due);
  assign push_word     = take && head_live && !i_kill && (beat_r <= LAST_BEAT) && on_time;

  // Update the queue entries
  always_comb begin
    queue_nxt = queue_r;
    if (underrun) begin
      queue_nxt[sector_slot_r].underrun = 1'b1;
    end
    if (i_kill) begin
      queue_nxt[sector_slot_r].ended = 1'b1;
      queue_nxt[sector_slot_r].early_end = 1'b1;
    end
    if (i_end) begin
      queue_nxt[sector_slot_r].ended = 1'b1;
    end
    if (push_gate) begin
      queue_nxt[tail_r] = '{
          refused: i_ignore,
          ended: 1'b0,
          underrun: 1'b0,
          early_end: 1'b0,
          tag: i_tag
      };
    end
  end

  assign head_nxt = head_r + QUEUE_PTR_W'(complete_gate);
  assign count_nxt = count_r + (QUEUE_PTR_W + 1)'(push_gate) - (QUEUE_PTR_W + 1)'(complete_gate);
  assign head_live_nxt = (count_nxt != '0) && !queue_nxt[head_nxt].refused && !queue_nxt[head_nxt].ended;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r    <= '0;
      tail_r    <= '0;
      count_r   <= '0;
      drops_r   <= '0;
      o_dropped <= 1'b0;
    end else begin
      head_r    <= head_nxt;
      tail_r    <= tail_r + QUEUE_PTR_W'(push_gate);
      count_r   <= count_nxt;
      drops_r   <= drops_nxt;
      o_dropped <= drop;
    end
  end

  always_ff @(posedge i_clk) begin
    queue_r <= queue_nxt;
    if (start) begin
      sector_slot_r <= tail_r;
    end
  end

  // Follow the head packet
  assign done_nxt = complete ? 1'b0 : (done_r || (take && i_ws_tlast));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || complete) begin
      beat_r     <= '0;
      done_r     <= 1'b0;
      mismatch_r <= 1'b0;
      length_r   <= 1'b0;
    end else if (take) begin
      beat_r <= (beat_r == PAST_BEAT) ? beat_r : beat_r + 1'b1;
      done_r <= done_nxt;
      if (beat_r == '0 && has_head && i_ws_tuser != head.tag) begin
        mismatch_r <= 1'b1;
      end
      if (beat_r == PAST_BEAT || (i_ws_tlast && beat_r != LAST_BEAT)) begin
        length_r <= 1'b1;
      end
    end
  end

  // Keep the first beat's tag for a dropped gate's status
  always_ff @(posedge i_clk) begin
    if (take && beat_r == '0) begin
      first_user_r <= i_ws_tuser;
    end
  end

  // Count due words and hold the on-time ones
  assign level_nxt = i_kill ? '0 : level_r + (FIFO_PTR_W + 1)'(push_word) - (FIFO_PTR_W + 1)'(pop_word);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill) begin
      wptr_r  <= '0;
      rptr_r  <= '0;
      level_r <= '0;
    end else begin
      wptr_r  <= wptr_r + FIFO_PTR_W'(push_word);
      rptr_r  <= rptr_r + FIFO_PTR_W'(pop_word);
      level_r <= level_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || start) begin
      due_r <= '0;
    end else begin
      due_r <= due_nxt;
    end
  end

  mk_ram_1r1w #(
      .WIDTH(DATA_W),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (push_word),
      .i_waddr(wptr_r),
      .i_wdata(i_ws_tdata),
      .i_re   (pop_word),
      .i_raddr(rptr_r),
      .o_rdata(fifo_data)
  );

  // Ready for the next cycle's beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= 1'b0;
    end else begin
      ready_r <= ((count_nxt != '0) || (drops_nxt != '0)) && !done_nxt
          && (!head_live_nxt || level_nxt < (FIFO_PTR_W + 1)'(DEPTH));
    end
  end

  assign o_ws_tready = ready_r;

  // Hand the due word on, zeros when it was missing
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_word_valid <= 1'b0;
      fill_r       <= 1'b0;
      o_missing    <= 1'b0;
    end else begin
      o_word_valid <= i_due;
      fill_r       <= !pop_word;
      if (start) begin
        o_missing <= 1'b0;
      end else if (i_due && !pop_word) begin
        o_missing <= 1'b1;
      end
    end
  end

  assign o_word = fill_r ? '0 : fifo_data;

  // Push the head's status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_status_valid <= 1'b0;
      o_busy         <= 1'b0;
    end else begin
      o_status_valid <= complete;
      o_busy         <= (count_nxt != '0) || (drops_nxt != '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete_drop) begin
      o_status <= '{
          dropped: 1'b1,
          refused: 1'b1,
          tag_mismatch: 1'b0,
          length_error: length_r,
          early_end: 1'b0,
          underrun: 1'b0,
          tag: first_user_r
      };
    end else if (complete_gate) begin
      o_status <= '{
          dropped: 1'b0,
          refused: head.refused,
          tag_mismatch: mismatch_r,
          length_error: length_r,
          early_end: head.early_end,
          underrun: head.underrun,
          tag: head.tag
      };
    end
  end

`ifdef FORMAL
  // Same invariants as single expressions for the proof
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      f_level_bound : assert (level_r <= (FIFO_PTR_W + 1)'(DEPTH));
      f_queue_bound : assert (count_r <= (QUEUE_PTR_W + 1)'(GATES));
      f_pointer_gap : assert (FIFO_PTR_W'(wptr_r - rptr_r) == FIFO_PTR_W'(level_r));
      f_fifo_only_live : assert (level_r == '0 || head_live);
      f_fifo_aligned : assert (level_r == '0 || beat_r == due_r + BEAT_CNT_W'(level_r));
      f_no_early_beat : assert (!head_live || level_r != '0 || beat_r <= due_r);
      f_ready_needs_head : assert (!ready_r || ((has_head || drops_r != '0) && !done_r));
      f_drops_last : assert (!push_gate || drops_held == '0);
      f_due_bound : assert (due_r <= PAST_BEAT);
    end
  end
`endif

`ifndef SYNTHESIS
  // Shadow beat numbers of the FIFO words
  logic [BEAT_CNT_W-1:0] shadow_beat_r[DEPTH];
  always_ff @(posedge i_clk) begin
    if (push_word) begin
      shadow_beat_r[wptr_r] <= beat_r;
    end
  end

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_gate |-> (count_r < (QUEUE_PTR_W + 1)'(GATES) || complete_gate));
  a_drops_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push_gate |-> (drops_held == '0));
  a_one_gate_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_start && i_ignore));
  a_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push_word |-> (level_r < (FIFO_PTR_W + 1)'(DEPTH) || pop_word));
  a_fifo_empty_at_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> (level_r == '0));
  a_fifo_holds_due_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop_word |-> (shadow_beat_r[rptr_r] == due_r));
  a_fifo_only_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (level_r != '0) |-> head_live);
  a_no_take_when_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> !done_r);
  a_due_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_due |-> (due_r < PAST_BEAT));
  a_ready_needs_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ready_r |-> ((has_head || drops_r != '0) && !done_r));
  a_level_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= (FIFO_PTR_W + 1)'(DEPTH));
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (QUEUE_PTR_W + 1)'(GATES));
  a_pointer_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) FIFO_PTR_W'(wptr_r - rptr_r) == FIFO_PTR_W'(level_r));
  a_fifo_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (level_r != '0) |-> (beat_r == due_r + BEAT_CNT_W'(level_r)));
  a_no_early_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (head_live && level_r == '0) |-> (beat_r <= due_r));
  a_due_bound_reg :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) due_r <= PAST_BEAT);
`endif

endmodule
