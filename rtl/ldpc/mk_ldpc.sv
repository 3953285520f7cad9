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
    input  logic               i_resume,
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
    output logic [      Z-1:0] o_hd_data,
    // APP values
    input  logic               i_app_re,
    input  logic [  COL_W-1:0] i_app_column,
    output logic               o_app_valid,
    output logic [Z*APP_W-1:0] o_app_data,
    input  logic               i_app_we,
    input  logic [  COL_W-1:0] i_app_wcolumn,
    input  logic [Z*APP_W-1:0] i_app_wdata
);

  localparam int SHIFT_BITS = $clog2(Z);
  localparam int COL_BITS = $clog2(NB_MAX);
  localparam int ENTRY_BITS = $clog2(NNZ_MAX);
  localparam int FIFO_BITS = $clog2(DEG_MAX);
  localparam int APP_WORD = Z * APP_W;
  localparam int FIFO_LANES = (Z < MSG_GROUP_LANES) ? Z : MSG_GROUP_LANES;
  localparam int FIFO_GROUPS = Z / FIFO_LANES;
  localparam int TAG_W = $bits(block_tag_t);
  localparam int INFO_COLUMN = INFO_BITS / Z;
  localparam int INFO_LANE = INFO_BITS % Z;
  localparam int LAYER_BITS = $clog2(MB_MAX);
  localparam int MSG_GROUPS = Z / ((Z < MSG_GROUP_LANES) ? Z : MSG_GROUP_LANES);
  localparam int SIGN_GROUPS = Z / ((Z < SIGN_GROUP_LANES) ? Z : SIGN_GROUP_LANES);

  // The APP memory is split into groups of lanes, each with its own read port registers,
  // so that no register drives the read address of more than eight tiles
  localparam int GROUP_MAX_W = 256;
  localparam int GROUP_W = (APP_WORD < GROUP_MAX_W) ? APP_WORD : GROUP_MAX_W;
  localparam int GROUPS = APP_WORD / GROUP_W;
  localparam int GROUP_LANES = GROUP_W / APP_W;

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
  code_entry_t ahead;
  logic [COL_W-1:0] column_nxt;
  logic [ENTRY_W-1:0] entry_word;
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
  /* verilator lint_on UNUSEDSIGNAL */
  logic ready;
  logic bypass;
  logic bypass_r;
  app_col_t bypass_data_r;
  app_col_t app_rdata;
  app_col_t read_select;
  logic [Z-1:0][Q_W-1:0] q_r;
  logic [Z-1:0] hard_r;

  // Check messages
  cn_msg_t [Z-1:0] new_msg;
  logic transfer_r;
  logic [POS_W-1:0] transfer_pos_r;
  logic transfer_end_r;
  logic [LAYER_W-1:0] transfer_layer_r;
  logic [NNZ_W-1:0] transfer_entry_r;
  logic msg_we;
  logic [LAYER_W-1:0] msg_layer;
  logic sign_we;
  logic [NNZ_W-1:0] sign_entry;
  logic [Z-1:0] sign_data;
  logic msg_we_nxt;
  logic [LAYER_W-1:0] msg_layer_nxt;
  logic sign_we_nxt;
  logic [NNZ_W-1:0] sign_entry_nxt;

  // Block FIFO between minimum search and write phase
  logic fifo_re;
  logic fifo_re_nxt;
  logic [FIFO_BITS-1:0] fifo_wptr_nxt;
  logic [FIFO_BITS-1:0] fifo_rptr_nxt;
  logic [FIFO_BITS-1:0] fifo_wptr_r;
  logic [FIFO_BITS-1:0] fifo_rptr_r;
  logic [FIFO_BITS:0] fifo_count_r;
  block_tag_t cn_tag;
  block_tag_t w1_tag;
  logic [Z-1:0][Q_W-1:0] w1_q;
  logic [Z-1:0] w1_hard;

  // Write phase
  logic [POS_W-1:0] w0_pos;
  logic [NNZ_W-1:0] w0_entry;
  logic w0_last;
  logic w0_end;
  logic [LAYER_W-1:0] w0_layer;
  logic w1_valid;
  logic layer_end;
  logic layer_iteration_end;
  logic layer_satisfied;
  logic layer_flipped;
  logic squash;
  logic squash_nxt;
  logic write_event;
  logic write_enable;
  logic [COL_W-1:0] write_column;
  app_col_t write_data;
  logic write_enable_nxt;
  logic [COL_W-1:0] write_column_nxt;
  logic write_busy;

  // Load, APP and hard-decision ports
  logic load_valid_nxt;
  logic [COL_W-1:0] load_column_nxt;
  logic load_valid_r;
  logic [COL_W-1:0] load_column_r;
  app_col_t load_data_r;
  logic app_we;
  logic [COL_BITS-1:0] app_waddr;
  app_col_t app_wdata;
  logic [GROUPS-1:0] app_we_r;
  logic [GROUPS-1:0][COL_BITS-1:0] app_waddr_r;
  logic run_nxt;
  logic port_re;
  logic [COL_BITS-1:0] port_column;
  logic [GROUPS-1:0] read_run_r;
  logic [GROUPS-1:0][COL_BITS-1:0] read_column_r;
  logic port_read_r;
  logic port_app_r;
  logic hd_out_valid_r;
  logic app_out_valid_r;

  logic hazard_empty;
  logic pipe_empty;

  // Code store, read in every cycle out of reset one entry ahead of the list pointer
  mk_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(NNZ_MAX)
  ) u_code (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_code_we),
      .i_waddr(i_code_addr[ENTRY_BITS-1:0]),
      .i_wdata(i_code_entry),
      .i_re   (i_rst_n),
      .i_raddr(code_raddr),
      .o_rdata(entry_word)
  );

  assign ahead = code_entry_t'(entry_word);

  always_ff @(posedge i_clk) begin
    info_columns_r <= i_code_nb - COL_W'(i_code_mb);
  end

  mk_ldpc_ctrl #(
      .MB_MAX (MB_MAX),
      .NNZ_MAX(NNZ_MAX)
  ) u_ctrl (
      .i_clk                   (i_clk),
      .i_rst_n                 (i_rst_n),
      .i_start                 (i_start),
      .i_resume                (i_resume),
      .i_iter_limit            (i_iter_limit),
      .i_abort                 (i_abort),
      .i_code_mb               (i_code_mb),
      .i_code_we               (i_code_we),
      .i_code_waddr            (i_code_addr[ENTRY_BITS-1:0]),
      .i_code_wentry           (code_entry_t'(i_code_entry)),
      .o_code_raddr            (code_raddr),
      .i_ahead                 (ahead),
      .o_column_nxt            (column_nxt),
      .o_run_nxt               (run_nxt),
      .i_ready                 (ready),
      .o_issue                 (issue),
      .o_issue_side            (issue_side),
      .i_transfer              (transfer_r),
      .i_transfer_pos          (transfer_pos_r),
      .i_transfer_iteration_end(transfer_end_r),
      .i_transfer_layer        (transfer_layer_r),
      .i_transfer_entry        (transfer_entry_r),
      .i_transfer_nxt          (cn_side_r.valid && cn_side_r.last),
      .o_fifo_re               (fifo_re),
      .o_fifo_re_nxt           (fifo_re_nxt),
      .o_w0_pos                (w0_pos),
      .o_w0_entry              (w0_entry),
      .o_w0_last               (w0_last),
      .o_w0_iteration_end      (w0_end),
      .o_w0_layer              (w0_layer),
      .i_w1_valid              (w1_valid),
      .i_layer_end             (layer_end),
      .i_iteration_end         (layer_iteration_end),
      .i_layer_satisfied       (layer_satisfied),
      .i_layer_flipped         (layer_flipped),
      .i_msg_we                (msg_we),
      .i_msg_layer             (msg_layer),
      .o_squash                (squash),
      .o_squash_nxt            (squash_nxt),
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
      .i_write_column(write_column[COL_BITS-1:0]),
      .o_ready       (ready),
      .o_bypass      (bypass),
      .o_empty       (hazard_empty)
  );

  // APP memory write port. Each lane group takes the enable and the address from registers of
  // its own, loaded a cycle early.
  assign app_we = write_enable || load_valid_r;
  assign app_waddr = load_valid_r ? load_column_r[COL_BITS-1:0] : write_column[COL_BITS-1:0];
  assign app_wdata = load_valid_r ? load_data_r : write_data;

  // Port reads come only while the decoder is idle
  assign port_re = i_hd_re || i_app_re;
  assign port_column = i_app_re ? i_app_column[COL_BITS-1:0] : i_hd_column[COL_BITS-1:0];

  // APP memory, one lane group per RAM. While the decoder runs, every group addresses the column
  // of the entry at the list pointer from registers loaded a cycle early, and reads it only in a
  // cycle with an issue. The registers are kept apart in synthesis, because merged they would
  // drive the address of every tile again.
  for (genvar g = 0; g < GROUPS; g++) begin : g_app
    logic read_re;
    logic [COL_BITS-1:0] read_raddr;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_run_r[g] <= 1'b0;
      end else begin
        read_run_r[g] <= run_nxt;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      read_column_r[g] <= column_nxt[COL_BITS-1:0];
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        app_we_r[g] <= 1'b0;
      end else begin
        app_we_r[g] <= load_valid_nxt || write_enable_nxt;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (load_valid_nxt) begin
        app_waddr_r[g] <= load_column_nxt[COL_BITS-1:0];
      end else begin
        app_waddr_r[g] <= write_column_nxt[COL_BITS-1:0];
      end
    end

    assign read_re = (issue || port_re) && i_rst_n;
    assign read_raddr = read_run_r[g] ? read_column_r[g] : port_column;

    mk_ram_1r1w #(
        .WIDTH(GROUP_W),
        .DEPTH(NB_MAX)
    ) u_app (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (app_we_r[g] && i_rst_n),
        .i_waddr(app_waddr_r[g]),
        .i_wdata(app_wdata[g*GROUP_LANES+:GROUP_LANES]),
        .i_re   (read_re),
        .i_raddr(read_raddr),
        .o_rdata(app_rdata[g*GROUP_LANES+:GROUP_LANES])
    );
  end

  // Register loads and APP writes with shortened bits at full confidence
  assign load_valid_nxt  = i_load_valid || i_app_we;
  assign load_column_nxt = i_app_we ? i_app_wcolumn : i_load_column;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_valid_r <= 1'b0;
    end else begin
      load_valid_r <= load_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    logic [Z-1:0] known;
    known = shortened(load_column_nxt, info_columns_r);
    load_column_r <= load_column_nxt;
    for (int i = 0; i < Z; i++) begin
      if (known[i]) begin
        load_data_r[i] <= APP_W'(APP_MAX);
      end else if (i_app_we) begin
        load_data_r[i] <= i_app_wdata[i*APP_W+:APP_W];
      end else begin
        load_data_r[i] <= {
          {(APP_W - LLR_W) {i_load_llr[i*LLR_W+LLR_W-1]}}, i_load_llr[i*LLR_W+:LLR_W]
        };
      end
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

  // Reuse the bypass register for port reads, which only come while no read
  // is issued
  always_ff @(posedge i_clk) begin
    if (issue && bypass) begin
      bypass_data_r <= write_data;
    end else if (port_read_r) begin
      bypass_data_r <= app_rdata;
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

  // Select the read value, rotate it and remove the old message
  assign read_select = bypass_r ? bypass_data_r : app_rdata;

  mk_ldpc_read #(
      .Z      (Z),
      .MB_MAX (MB_MAX),
      .NNZ_MAX(NNZ_MAX)
  ) u_read (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_data          (read_select),
      .i_shift         (rd_side_r.shift[SHIFT_BITS-1:0]),
      .i_rd_valid      (rd_side_r.valid),
      .i_rd_layer      (rd_side_r.layer),
      .i_rd_entry      (rd_side_r.entry),
      .i_qs_pos        (qs_side_r.pos),
      .i_qs_no_message (qs_side_r.no_message),
      .i_msg_we_nxt    (msg_we_nxt),
      .i_msg_layer_nxt (msg_layer_nxt),
      .i_msg           (new_msg),
      .i_sign_we_nxt   (sign_we_nxt),
      .i_sign_entry_nxt(sign_entry_nxt),
      .i_sign          (sign_data),
      .o_q             (q_r),
      .o_hard          (hard_r)
  );

  // Minimum search
  mk_ldpc_cnu #(
      .Z(Z)
  ) u_cnu (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (cn_side_r.valid),
      .i_first   (cn_side_r.first),
      .i_pos     (cn_side_r.pos),
      .i_q       (q_r),
      .i_transfer(transfer_r),
      .o_result  (new_msg)
  );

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
    transfer_entry_r <= cn_side_r.entry;
  end

  // Block FIFO, one RAM per lane group with the block tag at the low end of the first. Each RAM
  // has its own port registers, loaded a cycle early.
  assign cn_tag.entry  = cn_side_r.entry;
  assign cn_tag.shift  = cn_side_r.shift;
  assign cn_tag.column = cn_side_r.column;
  assign fifo_wptr_nxt = fifo_wptr_r + FIFO_BITS'(cn_side_r.valid);
  assign fifo_rptr_nxt = fifo_rptr_r + FIFO_BITS'(fifo_re);

  for (genvar g = 0; g < FIFO_GROUPS; g++) begin : g_fifo
    localparam int WORD_W = FIFO_LANES * (Q_W + 1) + ((g == 0) ? TAG_W : 0);
    logic                 we_r;
    logic [FIFO_BITS-1:0] waddr_r;
    logic                 re_r;
    logic [FIFO_BITS-1:0] raddr_r;
    logic [   WORD_W-1:0] wdata;
    logic [   WORD_W-1:0] rdata;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        we_r <= 1'b0;
        re_r <= 1'b0;
      end else begin
        we_r <= qs_side_r.valid;
        re_r <= fifo_re_nxt;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      waddr_r <= fifo_wptr_nxt;
      raddr_r <= fifo_rptr_nxt;
    end

    if (g == 0) begin : g_tag
      assign wdata = {hard_r[FIFO_LANES-1:0], q_r[FIFO_LANES-1:0], cn_tag};
      assign {w1_hard[FIFO_LANES-1:0], w1_q[FIFO_LANES-1:0], w1_tag} = rdata;
    end else begin : g_lanes
      assign wdata = {hard_r[g*FIFO_LANES+:FIFO_LANES], q_r[g*FIFO_LANES+:FIFO_LANES]};
      assign {w1_hard[g*FIFO_LANES+:FIFO_LANES], w1_q[g*FIFO_LANES+:FIFO_LANES]} = rdata;
    end

    mk_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(DEG_MAX)
    ) u_fifo (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (we_r && i_rst_n),
        .i_waddr(waddr_r),
        .i_wdata(wdata),
        .i_re   (re_r && i_rst_n),
        .i_raddr(raddr_r),
        .o_rdata(rdata)
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wptr_r  <= '0;
      fifo_rptr_r  <= '0;
      fifo_count_r <= '0;
    end else begin
      fifo_wptr_r  <= fifo_wptr_nxt;
      fifo_rptr_r  <= fifo_rptr_nxt;
      fifo_count_r <= fifo_count_r + (FIFO_BITS + 1)'(cn_side_r.valid) - (FIFO_BITS + 1)'(fifo_re);
    end
  end

  // Write phase
  mk_ldpc_write #(
      .Z        (Z),
      .INFO_BITS(INFO_BITS)
  ) u_write (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (fifo_re),
      .i_pos             (w0_pos),
      .i_last            (w0_last),
      .i_iteration_end   (w0_end),
      .i_layer           (w0_layer),
      .i_entry           (w0_entry),
      .i_hard            (w1_hard),
      .i_q               (w1_q),
      .i_tag             (w1_tag),
      .i_msg             (new_msg),
      .i_squash          (squash),
      .i_squash_nxt      (squash_nxt),
      .i_info_columns    (info_columns_r),
      .o_w1_valid        (w1_valid),
      .o_layer_end       (layer_end),
      .o_iteration_end   (layer_iteration_end),
      .o_layer_satisfied (layer_satisfied),
      .o_layer_flipped   (layer_flipped),
      .o_msg_we          (msg_we),
      .o_msg_layer       (msg_layer),
      .o_sign_we         (sign_we),
      .o_sign_entry      (sign_entry),
      .o_sign_data       (sign_data),
      .o_msg_we_nxt      (msg_we_nxt),
      .o_msg_layer_nxt   (msg_layer_nxt),
      .o_sign_we_nxt     (sign_we_nxt),
      .o_sign_entry_nxt  (sign_entry_nxt),
      .o_write_event     (write_event),
      .o_write_enable    (write_enable),
      .o_write_column    (write_column),
      .o_write_data      (write_data),
      .o_write_enable_nxt(write_enable_nxt),
      .o_write_column_nxt(write_column_nxt),
      .o_busy            (write_busy)
  );

  // Port reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_read_r <= 1'b0;
      port_app_r <= 1'b0;
      hd_out_valid_r <= 1'b0;
      app_out_valid_r <= 1'b0;
    end else begin
      port_read_r <= (i_hd_re || i_app_re) && !issue;
      port_app_r <= i_app_re;
      hd_out_valid_r <= port_read_r && !port_app_r;
      app_out_valid_r <= port_read_r && port_app_r;
    end
  end

  assign o_hd_valid  = hd_out_valid_r;
  assign o_app_valid = app_out_valid_r;
  assign o_app_data  = bypass_data_r;

  always_comb begin
    for (int i = 0; i < Z; i++) begin
      o_hd_data[i] = bypass_data_r[i][APP_W-1];
    end
  end

  // Nothing in flight
  assign pipe_empty = !rd_side_r.valid && !rot_side_r.valid && !qs_side_r.valid &&
      !cn_side_r.valid && !write_busy && (fifo_count_r == '0) && hazard_empty;

`ifdef MK_LDPC_CHECKS
  // Reads still waiting for their write, per column, the value each column
  // holds in sequential order, and the decoder list
  logic [NB_MAX-1:0][1:0] outstanding_r;
  app_col_t shadow_r[NB_MAX];
  logic [NB_MAX-1:0] shadow_valid_r;
  code_entry_t code_shadow_r[NNZ_MAX];
  logic [LAYER_W-1:0] mb_shadow_r;
  logic read_outstanding;
  logic write_unmatched;
  logic read_stale;
  logic stop_odd_r;
  logic resumable_r;
  logic port_access;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      for (int c = 0; c < NB_MAX; c++) begin
        outstanding_r[c] <= outstanding_r[c]
            + 2'((issue && (int'(issue_side.column[COL_BITS-1:0]) == c)))
            - 2'((write_event && (int'(write_column[COL_BITS-1:0]) == c)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (app_we && i_rst_n) begin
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

  always_ff @(posedge i_clk) begin
    if (i_code_we) begin
      code_shadow_r[i_code_addr[ENTRY_BITS-1:0]] <= code_entry_t'(i_code_entry);
    end
    if (i_start && !o_busy) begin
      mb_shadow_r <= i_code_mb;
    end
  end

  // Any odd check of the decoded word, walking the list as the decoder does
  function automatic logic odd_checks();
    logic [Z-1:0] parity;
    logic odd;
    logic [LAYER_W-1:0] layers;
    parity = '0;
    odd = 1'b0;
    layers = '0;
    for (int e = 0; e < NNZ_MAX; e++) begin
      if (layers < mb_shadow_r) begin
        for (int i = 0; i < Z; i++) begin
          parity[i] ^= shadow_r[code_shadow_r[e].column[COL_BITS-1:0]]
              [(i+int'(code_shadow_r[e].shift))&(Z-1)][APP_W-1];
        end
        if (code_shadow_r[e].last) begin
          odd |= |parity;
          parity = '0;
          layers += LAYER_W'(1);
        end
      end
    end
    return odd;
  endfunction

  // Recompute the syndrome only when a converged decode ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stop_odd_r <= 1'b0;
    end else if (o_done && o_converged) begin
      stop_odd_r <= odd_checks();
    end else begin
      stop_odd_r <= 1'b0;
    end
  end

  // Resume only a decode that ended normally
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resumable_r <= 1'b0;
    end else if (o_done) begin
      resumable_r <= 1'b1;
    end else if (i_start || o_abort_done || i_code_we) begin
      resumable_r <= 1'b0;
    end
  end

  assign read_outstanding = issue &&
      !((outstanding_r[issue_side.column[COL_BITS-1:0]] == 2'd0) ||
        ((outstanding_r[issue_side.column[COL_BITS-1:0]] == 2'd1) && write_event &&
         (write_column[COL_BITS-1:0] == issue_side.column[COL_BITS-1:0])));
  assign write_unmatched = write_event && (outstanding_r[write_column[COL_BITS-1:0]] == 2'd0);
  assign read_stale = rd_side_r.valid && shadow_valid_r[rd_side_r.column[COL_BITS-1:0]] &&
      (read_select != shadow_r[rd_side_r.column[COL_BITS-1:0]]);
  assign port_access = i_hd_re || i_app_re || i_app_we || i_load_valid;

  // No column is read while an earlier read of it waits for its write
  a_hazard_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_outstanding);
  // Every write belongs to an outstanding read of its column
  a_hazard_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !write_unmatched);
  // The value read is the latest one written to the column
  a_hazard_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_stale);
  // A converged decode ends on a codeword
  a_stop_syndrome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stop_odd_r);
  // The block FIFO never holds more than one layer
  a_fifo_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(fifo_count_r > (FIFO_BITS + 1)'(DEG_MAX)));
  // Resume only after a decode that ended with done
  a_resume_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_start && i_resume && !resumable_r && !o_done));
  // Ports and loads only while idle, one read at a time
  a_port_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !((port_access && (o_busy || i_start)) || (load_valid_r && write_event)));
  a_port_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_hd_re && i_app_re));
  a_port_one_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_app_we && i_load_valid));

  // Port registers of every FIFO group match the pointers
  for (genvar g = 0; g < FIFO_GROUPS; g++) begin : g_fifo_check
    a_fifo_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (g_fifo[g].we_r == cn_side_r.valid) && (g_fifo[g].re_r == fifo_re) &&
        (!cn_side_r.valid || (g_fifo[g].waddr_r == fifo_wptr_r)) &&
        (!fifo_re || (g_fifo[g].raddr_r == fifo_rptr_r)));
  end

  // Write port registers of every APP group match the write phase and the loads
  for (genvar g = 0; g < GROUPS; g++) begin : g_app_write_check
    a_app_write_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (app_we_r[g] == app_we) && (!app_we || (app_waddr_r[g] == app_waddr)));
  end

  // Store port registers of every lane group match the write phase and the read pipeline
  for (genvar g = 0; g < MSG_GROUPS; g++) begin : g_msg_check
    a_msg_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (u_read.g_msg[g].we_r == msg_we) && (u_read.g_msg[g].re_r == rot_side_r.valid) &&
        (!msg_we || (u_read.g_msg[g].waddr_r == LAYER_BITS'(msg_layer))) &&
        (!rot_side_r.valid || (u_read.g_msg[g].raddr_r == LAYER_BITS'(rot_side_r.layer))));
  end

  for (genvar g = 0; g < SIGN_GROUPS; g++) begin : g_sign_check
    a_sign_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (u_read.g_sign[g].we_r == sign_we) && (u_read.g_sign[g].re_r == rot_side_r.valid) &&
        (!rot_side_r.valid || (u_read.g_sign[g].raddr_r == ENTRY_BITS'(rot_side_r.entry))));
`ifndef SYNTHESIS
    // The entry that the write phase counts is the one the block carries through the FIFO. The
    // proof leaves this out, because it would need an invariant over the tags in the FIFO.
    a_sign_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !sign_we || (u_read.g_sign[g].waddr_r == ENTRY_BITS'(sign_entry)));
`endif
  end

`ifndef MK_RAM_MACROS
  // Helper invariants of the unbounded hazard proof. They read the behavioural
  // arrays of the RAM wrappers, so the macro build leaves them out.
  logic [POS_W-1:0] open_r;
  logic [NB_MAX-1:0][7:0] inflight;
  logic inflight_ok;
  logic fifo_ok;
  logic position_ok;
  logic idle_ok;
  logic control_ok;
  logic memory_ok;
  logic [GROUPS-1:0] app_memory_ok;
  logic [ENTRY_BITS-1:0] ahead_index;

  // Count blocks of the layer in the minimum search that already sit in the FIFO
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else if (cn_side_r.valid) begin
      open_r <= cn_side_r.last ? '0 : open_r + POS_W'(1);
    end
  end

  // Count the blocks of each column between issue and write
  always_comb begin
    logic [COL_W-1:0] column;
    inflight = '0;
    if (rd_side_r.valid) inflight[rd_side_r.column[COL_BITS-1:0]] += 8'd1;
    if (rot_side_r.valid) inflight[rot_side_r.column[COL_BITS-1:0]] += 8'd1;
    if (qs_side_r.valid) inflight[qs_side_r.column[COL_BITS-1:0]] += 8'd1;
    if (cn_side_r.valid) inflight[cn_side_r.column[COL_BITS-1:0]] += 8'd1;
    // The tag sits at the low end of a FIFO word, with the column lowest
    for (int k = 0; k < DEG_MAX; k++) begin
      column = g_fifo[0].u_fifo.g_array.mem_r[FIFO_BITS'(fifo_rptr_r+FIFO_BITS'(k))][COL_W-1:0];
      if (k < int'(fifo_count_r)) inflight[column[COL_BITS-1:0]] += 8'd1;
    end
    if (u_write.w1_valid_r) inflight[w1_tag.column[COL_BITS-1:0]] += 8'd1;
    if (u_write.w2_side_r.valid) inflight[u_write.w2_side_r.column[COL_BITS-1:0]] += 8'd1;
    if (u_write.w3_side_r.valid) inflight[u_write.w3_side_r.column[COL_BITS-1:0]] += 8'd1;
    if (u_write.wr_side_r.valid) inflight[u_write.wr_side_r.column[COL_BITS-1:0]] += 8'd1;
  end

  // Match the scoreboard and the read count of every column with the blocks in flight
  always_comb begin
    inflight_ok = 1'b1;
    for (int c = 0; c < NB_MAX; c++) begin
      inflight_ok &= (inflight[c] <= 8'd1) && (8'(outstanding_r[c]) == inflight[c]) &&
          (u_hazard.pending_r[c] == (inflight[c] != 8'd0));
    end
  end

  // Split the FIFO count into the layer being written and the layer being searched
  always_comb begin
    logic [POS_W+1:0] layer_blocks;
    logic [POS_W+1:0] transfer_blocks;
    layer_blocks = (POS_W + 2)'(u_ctrl.remain_r) + (POS_W + 2)'(open_r);
    transfer_blocks = transfer_r ? (POS_W + 2)'(transfer_pos_r) + (POS_W + 2)'(1) : '0;
    fifo_ok = (fifo_count_r <= (FIFO_BITS + 1)'(DEG_MAX)) &&
        (fifo_wptr_r == fifo_rptr_r + FIFO_BITS'(fifo_count_r)) &&
        (layer_blocks <= (POS_W + 2)'(DEG_MAX)) &&
        ((POS_W + 2)'(fifo_count_r) == layer_blocks + transfer_blocks) &&
        (!transfer_r || (open_r == '0));
  end

  // Follow block positions from the minimum search back to the issue pointer
  always_comb begin
    logic [POS_W-1:0] expected;
    read_side_t stage[4];
    stage[0] = cn_side_r;
    stage[1] = qs_side_r;
    stage[2] = rot_side_r;
    stage[3] = rd_side_r;
    expected = open_r;
    position_ok = (int'(u_ctrl.pos_r) <= int'(u_ctrl.ptr_r));
    for (int s = 0; s < 4; s++) begin
      if (stage[s].valid) begin
        position_ok &= (stage[s].pos == expected) && (stage[s].first == (stage[s].pos == '0)) &&
            (int'(stage[s].pos) <= int'(stage[s].entry));
        expected = stage[s].last ? '0 : stage[s].pos + POS_W'(1);
      end
    end
    position_ok &= (u_ctrl.pos_r == expected);
  end

  // Keep the pipeline empty while the decoder is idle
  assign idle_ok = u_ctrl.run_r || (!rd_side_r.valid && !rot_side_r.valid && !qs_side_r.valid &&
      !cn_side_r.valid && !transfer_r && (fifo_count_r == '0) && (u_ctrl.remain_r == '0) &&
      !write_busy && (open_r == '0) && (u_hazard.pending_r == '0) && (u_ctrl.pos_r == '0));

  // Bound the iteration count and the streak of satisfied layers
  assign control_ok = (u_ctrl.limit_r != '0) && (u_ctrl.mb_r != '0) &&
      (!u_ctrl.run_r || u_ctrl.stop_r || (o_iterations < u_ctrl.limit_r)) &&
      (!u_ctrl.run_r || (o_iterations <= u_ctrl.limit_r)) &&
      ((u_ctrl.streak_r < u_ctrl.mb_r) || (u_ctrl.stop_r && (u_ctrl.streak_r == u_ctrl.mb_r))) &&
      (!load_valid_r || !u_ctrl.run_r);

  // Hold every APP group equal to its shadow
  for (genvar g = 0; g < GROUPS; g++) begin : g_app_check
    always_comb begin
      logic group_ok;
      group_ok = 1'b1;
      for (int c = 0; c < NB_MAX; c++) begin
        group_ok &= !shadow_valid_r[c] ||
            (g_app[g].u_app.g_array.mem_r[c] == shadow_r[c][g*GROUP_LANES+:GROUP_LANES]);
      end
      app_memory_ok[g] = group_ok;
    end
  end

  // Hold the entry at the issue pointer, the store output one entry ahead and the copy of
  // entry 0 equal to the store
  assign ahead_index = (int'(u_ctrl.ptr_r) == NNZ_MAX - 1) ? '0 : u_ctrl.ptr_r + ENTRY_BITS'(1);
  assign memory_ok = (app_memory_ok == '1) && (!u_ctrl.run_r ||
      ((u_ctrl.entry_r == u_code.g_array.mem_r[u_ctrl.ptr_r]) &&
       (entry_word == u_code.g_array.mem_r[ahead_index]) &&
       (u_ctrl.first_entry_r == u_code.g_array.mem_r[0])));

  f_inflight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_ok);
  f_fifo :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fifo_ok);
  f_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) position_ok);
  f_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) idle_ok);
  f_control :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) control_ok);
  f_memory :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) memory_ok);
`endif

  // Reach a bypass read and a hazard stall
  c_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) bypass_r);
  c_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) o_busy && !ready);
`endif

endmodule
