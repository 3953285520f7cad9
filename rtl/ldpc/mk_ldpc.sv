// LDPC layered min-sum decoder

// Checks run in simulation and in the formal build, which defines SYNTHESIS
`ifndef MK_LDPC_CHECKS
`ifndef SYNTHESIS
`define MK_LDPC_CHECKS
`elsif FORMAL
`define MK_LDPC_CHECKS
`endif
`endif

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
    // Code store
    input  logic               i_code_we,
    input  logic [  NNZ_W-1:0] i_code_addr,
    input  logic [ENTRY_W-1:0] i_code_entry,
    input  logic [LAYER_W-1:0] i_code_mb,
    input  logic [  COL_W-1:0] i_code_nb,
    // Channel LLRs
    input  logic               i_load_valid,
    input  logic [  COL_W-1:0] i_load_column,
    input  logic [Z*LLR_W-1:0] i_load_llr,
    // Decode control
    input  logic               i_start,
    input  logic [ ITER_W-1:0] i_iter_limit,
    input  logic               i_abort,
    output logic               o_busy,
    output logic               o_done,
    output logic               o_converged,
    output logic [ ITER_W-1:0] o_iterations,
    output logic               o_abort_done,
    // Hard decisions
    input  logic               i_hd_re,
    input  logic [  COL_W-1:0] i_hd_column,
    output logic               o_hd_valid,
    output logic [      Z-1:0] o_hd_data
);

  localparam int SHIFT_BITS = $clog2(Z);
  localparam int COL_BITS = $clog2(NB_MAX);
  localparam int LAYER_BITS = $clog2(MB_MAX);
  localparam int ENTRY_BITS = $clog2(NNZ_MAX);
  localparam int FIFO_BITS = $clog2(DEG_MAX);
  localparam int APP_WORD = Z * APP_W;
  localparam int FIFO_WORD = Z * (Q_W + 1) + SHIFT_W + COL_W;
  localparam int INFO_COLUMN = INFO_BITS / Z;
  localparam int INFO_LANE = INFO_BITS % Z;

  typedef logic [Z-1:0][APP_W-1:0] app_col_t;

  // Lanes of a column that hold shortened bits
  function automatic logic [Z-1:0] shortened(input logic [COL_W-1:0] column,
                                             input logic [COL_W-1:0] info_columns);
    logic [Z-1:0] lanes;
    for (int i = 0; i < Z; i++) begin
      lanes[i] = (column < info_columns) &&
          ((int'(column) > INFO_COLUMN) || ((int'(column) == INFO_COLUMN) && (i >= INFO_LANE)));
    end
    return lanes;
  endfunction

  // Code and shape
  code_entry_t entry;
  logic [ENTRY_W-1:0] entry_word;
  logic code_re;
  logic [ENTRY_BITS-1:0] code_raddr;
  logic [COL_W-1:0] info_columns_r;

  // Read pipeline
  logic issue;
  read_side_t issue_side;
  read_side_t rd_side_r;
  read_side_t rot_side_r;
  read_side_t qs_side_r;
  // Stages share one sideband type, so each leaves some fields unread
  /* verilator lint_off UNUSEDSIGNAL */
  read_side_t cn_side_r;
  write_side_t wr_side_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ready;
  logic bypass;
  logic bypass_r;
  app_col_t bypass_data_r;
  app_col_t app_rdata;
  app_col_t read_select;
  app_col_t read_rotated;
  logic [Z-1:0][Q_W-1:0] q_nxt;
  logic [Z-1:0][Q_W-1:0] q_r;
  logic [Z-1:0] hard_r;

  // Check messages
  cn_msg_t [Z-1:0] old_msg;
  logic [Z-1:0] old_sign;
  cn_msg_t [Z-1:0] store_msg;
  cn_msg_t [Z-1:0] new_msg;
  logic unsatisfied;
  logic [Z-1:0] q_sign;
  logic transfer_r;
  logic [POS_W-1:0] transfer_pos_r;
  logic transfer_end_r;
  logic [LAYER_W-1:0] transfer_layer_r;

  // Block FIFO between minimum search and write phase
  logic fifo_re;
  logic [FIFO_BITS-1:0] fifo_wptr_r;
  logic [FIFO_BITS-1:0] fifo_rptr_r;
  logic [FIFO_BITS:0] fifo_count_r;
  logic [FIFO_WORD-1:0] fifo_wdata;
  logic [FIFO_WORD-1:0] fifo_rdata;

  // Write pipeline
  logic [POS_W-1:0] w0_pos;
  logic w0_last;
  logic w0_end;
  logic w1_valid_r;
  logic [POS_W-1:0] w1_pos_r;
  logic w1_last_r;
  logic w1_end_r;
  logic [Z-1:0][Q_W-1:0] w1_q;
  logic [Z-1:0] w1_hard;
  logic [SHIFT_W-1:0] w1_shift;
  logic [COL_W-1:0] w1_column;
  app_col_t w1_app;
  logic [Z-1:0] w1_flips;
  logic squash;
  app_col_t w2_app_r;
  write_side_t w2_side_r;
  write_side_t w3_side_r;
  app_col_t write_rotated;
  app_col_t write_data;
  logic write_event;
  logic write_enable;

  // Load and hard-decision ports
  logic load_valid_r;
  logic [COL_W-1:0] load_column_r;
  app_col_t load_data_r;
  logic app_we;
  logic [COL_BITS-1:0] app_waddr;
  app_col_t app_wdata;
  logic app_re;
  logic [COL_BITS-1:0] app_raddr;
  logic hd_valid_r;
  logic hd_out_valid_r;
  logic [Z-1:0] hd_data_r;

  logic hazard_empty;
  logic pipe_empty;

  // Code store
  mk_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(NNZ_MAX)
  ) u_code (
      .i_clk  (i_clk),
      .i_we   (i_code_we),
      .i_waddr(i_code_addr[ENTRY_BITS-1:0]),
      .i_wdata(i_code_entry),
      .i_re   (code_re && i_rst_n),
      .i_raddr(code_raddr),
      .o_rdata(entry_word)
  );

  assign entry = code_entry_t'(entry_word);

  always_ff @(posedge i_clk) begin
    info_columns_r <= i_code_nb - COL_W'(i_code_mb);
  end

  mk_ldpc_ctrl #(
      .NNZ_MAX(NNZ_MAX)
  ) u_ctrl (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_start                 (i_start),
      .i_iter_limit            (i_iter_limit),
      .i_abort                 (i_abort),
      .i_code_mb               (i_code_mb),
      .o_code_re               (code_re),
      .o_code_raddr            (code_raddr),
      .i_entry                 (entry),
      .i_ready                 (ready),
      .o_issue                 (issue),
      .o_issue_side            (issue_side),
      .i_transfer              (transfer_r),
      .i_transfer_pos          (transfer_pos_r),
      .i_transfer_iteration_end(transfer_end_r),
      .o_fifo_re               (fifo_re),
      .o_w0_pos                (w0_pos),
      .o_w0_last               (w0_last),
      .o_w0_iteration_end      (w0_end),
      .i_w1_valid              (w1_valid_r),
      .i_w1_last               (w1_last_r),
      .i_w1_iteration_end      (w1_end_r),
      .i_w1_flip               (|w1_flips),
      .i_unsatisfied           (unsatisfied),
      .o_squash                (squash),
      .i_pipe_empty            (pipe_empty),
      .o_busy                  (o_busy),
      .o_done                  (o_done),
      .o_abort_done            (o_abort_done),
      .o_iterations            (o_iterations),
      .o_converged             (o_converged)
  );

  mk_ldpc_hazard #(
      .NB_MAX(NB_MAX)
  ) u_hazard (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_read_column (issue_side.column[COL_BITS-1:0]),
      .i_read        (issue),
      .i_write       (write_event),
      .i_write_enable(write_enable),
      .i_write_column(wr_side_r.column[COL_BITS-1:0]),
      .o_ready       (ready),
      .o_bypass      (bypass),
      .o_empty       (hazard_empty)
  );

  // APP memory ports
  // Keep every memory quiet in reset, when the pipeline registers are not yet
  // cleared and may hold any address
  assign app_re = (issue || i_hd_re) && i_rst_n;
  assign app_raddr = issue ? issue_side.column[COL_BITS-1:0] : i_hd_column[COL_BITS-1:0];
  assign app_we = (write_enable || load_valid_r) && i_rst_n;
  assign app_waddr = load_valid_r ? load_column_r[COL_BITS-1:0] : wr_side_r.column[COL_BITS-1:0];
  assign app_wdata = load_valid_r ? load_data_r : write_data;

  mk_ram_1r1w #(
      .WIDTH(APP_WORD),
      .DEPTH(NB_MAX)
  ) u_app (
      .i_clk  (i_clk),
      .i_we   (app_we),
      .i_waddr(app_waddr),
      .i_wdata(app_wdata),
      .i_re   (app_re),
      .i_raddr(app_raddr),
      .o_rdata(app_rdata)
  );

  // Register the channel LLRs with shortened bits at full confidence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
    end else begin
      load_valid_r <= i_load_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [Z-1:0] known;
    known = shortened(i_load_column, info_columns_r);
    load_column_r <= i_load_column;
    for (int i = 0; i < Z; i++) begin
      load_data_r[i] <= known[i] ? APP_W'(APP_MAX) :
          {{(APP_W - LLR_W) {i_load_llr[i*LLR_W+LLR_W-1]}}, i_load_llr[i*LLR_W+:LLR_W]};
    end
  end

  // Capture the written column for a same-cycle read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_r <= 1'b0;
    end else begin
      bypass_r <= issue && bypass;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && bypass) begin
      bypass_data_r <= write_data;
    end
  end

  // Read pipeline sideband
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_side_r  <= '0;
      rot_side_r <= '0;
      qs_side_r  <= '0;
      cn_side_r  <= '0;
    end else begin
      rd_side_r  <= issue_side;
      rot_side_r <= rd_side_r;
      qs_side_r  <= rot_side_r;
      cn_side_r  <= qs_side_r;
    end
  end

  // Select the read value and rotate it into check order
  assign read_select = bypass_r ? bypass_data_r : app_rdata;

  mk_ldpc_rotate #(
      .Z    (Z),
      .WIDTH(APP_W),
      .RIGHT(1'b0)
  ) u_read_rotate (
      .i_clk  (i_clk),
      .i_data (read_select),
      .i_shift(rd_side_r.shift[SHIFT_BITS-1:0]),
      .o_data (read_rotated)
  );

  // Message memories, read two cycles after issue
  mk_ram_1r1w #(
      .WIDTH(Z * $bits(cn_msg_t)),
      .DEPTH(MB_MAX)
  ) u_msg (
      .i_clk  (i_clk),
      .i_we   (transfer_r && i_rst_n),
      .i_waddr(transfer_layer_r[LAYER_BITS-1:0]),
      .i_wdata(store_msg),
      .i_re   (rot_side_r.valid && rot_side_r.first && i_rst_n),
      .i_raddr(rot_side_r.layer[LAYER_BITS-1:0]),
      .o_rdata(old_msg)
  );

  mk_ram_1r1w #(
      .WIDTH(Z),
      .DEPTH(NNZ_MAX)
  ) u_sign (
      .i_clk  (i_clk),
      .i_we   (cn_side_r.valid && i_rst_n),
      .i_waddr(cn_side_r.entry[ENTRY_BITS-1:0]),
      .i_wdata(q_sign),
      .i_re   (rot_side_r.valid && i_rst_n),
      .i_raddr(rot_side_r.entry[ENTRY_BITS-1:0]),
      .o_rdata(old_sign)
  );

  // Subtract the old check message
  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic [MAG_W-1:0] magnitude;
      logic [MSG_W-1:0] message;
      magnitude = (old_msg[i].index == qs_side_r.pos) ? old_msg[i].min2 : old_msg[i].min1;
      message   = (old_msg[i].sign ^ old_sign[i]) ? -{1'b0, magnitude} : {1'b0, magnitude};
      if (qs_side_r.first_iteration) begin
        message = '0;
      end
      q_nxt[i] = {read_rotated[i][APP_W-1], read_rotated[i]} -
          {{(Q_W - MSG_W) {message[MSG_W-1]}}, message};
    end
  end

  always_ff @(posedge i_clk) begin
    q_r <= q_nxt;
    for (int i = 0; i < Z; i++) begin
      hard_r[i] <= read_rotated[i][APP_W-1];
    end
  end

  // Minimum search
  mk_ldpc_cnu #(
      .Z(Z)
  ) u_cnu (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (cn_side_r.valid),
      .i_first      (cn_side_r.first),
      .i_pos        (cn_side_r.pos),
      .i_q          (q_r),
      .i_hard       (hard_r),
      .i_transfer   (transfer_r),
      .o_store      (store_msg),
      .o_result     (new_msg),
      .o_unsatisfied(unsatisfied)
  );

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      q_sign[i] = q_r[i][Q_W-1];
    end
  end

  // Hand the finished layer to the write phase one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      transfer_r <= 1'b0;
    end else begin
      transfer_r <= cn_side_r.valid && cn_side_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    transfer_pos_r   <= cn_side_r.pos;
    transfer_end_r   <= cn_side_r.iteration_end;
    transfer_layer_r <= cn_side_r.layer;
  end

  // Block FIFO
  assign fifo_wdata = {hard_r, q_r, cn_side_r.shift, cn_side_r.column};

  mk_ram_1r1w #(
      .WIDTH(FIFO_WORD),
      .DEPTH(DEG_MAX)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_we   (cn_side_r.valid && i_rst_n),
      .i_waddr(fifo_wptr_r),
      .i_wdata(fifo_wdata),
      .i_re   (fifo_re && i_rst_n),
      .i_raddr(fifo_rptr_r),
      .o_rdata(fifo_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wptr_r  <= '0;
      fifo_rptr_r  <= '0;
      fifo_count_r <= '0;
    end else begin
      fifo_wptr_r  <= fifo_wptr_r + FIFO_BITS'(cn_side_r.valid);
      fifo_rptr_r  <= fifo_rptr_r + FIFO_BITS'(fifo_re);
      fifo_count_r <= fifo_count_r + (FIFO_BITS + 1)'(cn_side_r.valid) - (FIFO_BITS + 1)'(fifo_re);
    end
  end

  // Write phase sideband
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= fifo_re;
    end
  end

  always_ff @(posedge i_clk) begin
    w1_pos_r  <= w0_pos;
    w1_last_r <= w0_last;
    w1_end_r  <= w0_end;
  end

  // Add the new check message and saturate
  assign {w1_hard, w1_q, w1_shift, w1_column} = fifo_rdata;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      logic [MAG_W-1:0] magnitude;
      logic [MSG_W-1:0] message;
      logic [Q_W:0] sum;
      magnitude = (new_msg[i].index == w1_pos_r) ? new_msg[i].min2 : new_msg[i].min1;
      message = (new_msg[i].sign ^ w1_q[i][Q_W-1]) ? -{1'b0, magnitude} : {1'b0, magnitude};
      sum = {w1_q[i][Q_W-1], w1_q[i]} + {{(Q_W + 1 - MSG_W) {message[MSG_W-1]}}, message};
      if ($signed(sum) > $signed((Q_W + 1)'(APP_MAX))) begin
        w1_app[i] = APP_W'(APP_MAX);
      end else if ($signed(sum) < -$signed((Q_W + 1)'(APP_MAX))) begin
        w1_app[i] = APP_W'(-APP_MAX);
      end else begin
        w1_app[i] = sum[APP_W-1:0];
      end
      w1_flips[i] = w1_app[i][APP_W-1] ^ w1_hard[i];
    end
  end

  always_ff @(posedge i_clk) begin
    w2_app_r <= w1_app;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w2_side_r <= '0;
      w3_side_r <= '0;
      wr_side_r <= '0;
    end else begin
      w2_side_r.valid <= w1_valid_r;
      w2_side_r.squash <= squash;
      w2_side_r.shift <= w1_shift;
      w2_side_r.column <= w1_column;
      w3_side_r <= w2_side_r;
      wr_side_r <= w3_side_r;
    end
  end

  // Rotate back into column order
  mk_ldpc_rotate #(
      .Z    (Z),
      .WIDTH(APP_W),
      .RIGHT(1'b1)
  ) u_write_rotate (
      .i_clk  (i_clk),
      .i_data (w2_app_r),
      .i_shift(w2_side_r.shift[SHIFT_BITS-1:0]),
      .o_data (write_rotated)
  );

  // Pin shortened bits and write back
  always_comb begin
    logic [Z-1:0] known;
    known = shortened(wr_side_r.column, info_columns_r);
    for (int i = 0; i < Z; i++) begin
      write_data[i] = known[i] ? APP_W'(APP_MAX) : write_rotated[i];
    end
  end

  assign write_event  = wr_side_r.valid;
  assign write_enable = wr_side_r.valid && !wr_side_r.squash;

  // Hard decisions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hd_valid_r <= 1'b0;
      hd_out_valid_r <= 1'b0;
    end else begin
      hd_valid_r <= i_hd_re && !issue;
      hd_out_valid_r <= hd_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hd_valid_r) begin
      for (int i = 0; i < Z; i++) begin
        hd_data_r[i] <= app_rdata[i][APP_W-1];
      end
    end
  end

  assign o_hd_valid = hd_out_valid_r;
  assign o_hd_data = hd_data_r;

  // Nothing in flight
  assign pipe_empty = !rd_side_r.valid && !rot_side_r.valid && !qs_side_r.valid &&
      !cn_side_r.valid && !w1_valid_r && !w2_side_r.valid && !w3_side_r.valid &&
      !wr_side_r.valid && (fifo_count_r == '0) && hazard_empty;

`ifdef MK_LDPC_CHECKS
  // Reads still waiting for their write, per column, and the value each
  // column holds in sequential order
  logic [NB_MAX-1:0][1:0] outstanding_r;
  app_col_t shadow_r[NB_MAX];
  logic [NB_MAX-1:0] shadow_valid_r;
  logic read_outstanding;
  logic write_unmatched;
  logic read_stale;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      for (int c = 0; c < NB_MAX; c++) begin
        outstanding_r[c] <= outstanding_r[c]
            + 2'((issue && (int'(issue_side.column[COL_BITS-1:0]) == c)))
            - 2'((write_event && (int'(wr_side_r.column[COL_BITS-1:0]) == c)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (app_we) begin
      shadow_r[app_waddr] <= app_wdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      shadow_valid_r <= '0;
    end else if (app_we) begin
      shadow_valid_r[app_waddr] <= 1'b1;
    end
  end

  assign read_outstanding = issue &&
      !((outstanding_r[issue_side.column[COL_BITS-1:0]] == 2'd0) ||
        ((outstanding_r[issue_side.column[COL_BITS-1:0]] == 2'd1) && write_event &&
         (wr_side_r.column[COL_BITS-1:0] == issue_side.column[COL_BITS-1:0])));
  assign write_unmatched = write_event && (outstanding_r[wr_side_r.column[COL_BITS-1:0]] == 2'd0);
  assign read_stale = rd_side_r.valid && shadow_valid_r[rd_side_r.column[COL_BITS-1:0]] &&
      (read_select != shadow_r[rd_side_r.column[COL_BITS-1:0]]);

  // No column is read while an earlier read of it waits for its write
  a_hazard_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_outstanding);
  // Every write belongs to an outstanding read of its column
  a_hazard_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_unmatched);
  // The value read is the latest one written to the column
  a_hazard_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_stale);
  // The block FIFO never holds more than one layer
  a_fifo_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fifo_count_r > (FIFO_BITS + 1)'(DEG_MAX)));
  // Reach a bypass read and a hazard stall
  c_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bypass_r);
  c_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && !ready);
  // Loads land only while the pipeline is idle
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_valid_r && (o_busy || write_event)));
`endif

endmodule
