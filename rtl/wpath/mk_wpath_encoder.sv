// Systematic dual-diagonal encoder

module mk_wpath_encoder
  import mk_pkg::*;
  import mk_wpath_pkg::*;
#(
    parameter int Z = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // Sector start and abort
    input logic               i_start,
    input logic               i_kill,
    input logic [LAYER_W-1:0] i_mb,
    input logic [SHIFT_W-1:0] i_x,
    input logic [LAYER_W-1:0] i_m,

    // Scrambled payload words in order
    input logic              i_word_valid,
    input logic [DATA_W-1:0] i_word,

    // Encoder list from the code loader
    input logic                   i_enc_we,
    input logic       [NNZ_W-1:0] i_enc_addr,
    input enc_entry_t             i_enc_entry,

    // Parity columns for the media
    output logic               o_parity_ready,
    input  logic               i_parity_re,
    input  logic [LAYER_W-1:0] i_parity_index,
    output logic [      Z-1:0] o_parity
);

  localparam int COARSE_W = SHIFT_W / 2;
  localparam int COARSE = 1 << COARSE_W;
  localparam int DRAIN_CYCLES = 3;

  typedef enum logic [2:0] {
    ENC_IDLE,
    ENC_ISSUE,
    ENC_DRAIN,
    ENC_ROTATE,
    ENC_CHAIN,
    ENC_DONE
  } enc_state_e;

  enc_state_e                                    state_r;
  logic       [         LAYER_W-1:0]             mb_r;
  logic       [         SHIFT_W-1:0]             x_r;
  logic       [         LAYER_W-1:0]             m_r;

  // Column assembly
  logic       [       TX_WORD_W-1:0]             word_count_r;
  logic       [WORDS_PER_COLUMN-2:0][DATA_W-1:0] assembly_r;
  logic       [               Z-1:0]             pending_r;
  logic                                          pending_valid_r;
  logic       [           COL_W-1:0]             column_r;
  logic       [               Z-1:0]             info_r;
  logic                                          column_done;

  // List walk
  logic       [           NNZ_W-1:0]             next_r;
  logic       [           NNZ_W-1:0]             issue_r;
  logic       [           NNZ_W-1:0]             return_addr_r;
  logic                                          return_valid_r;
  enc_entry_t                                    entry;
  logic       [                 1:0]             drain_r;

  // Rotator and accumulator
  logic                                          rotate_valid;
  logic       [               Z-1:0]             rotate_in;
  logic       [         SHIFT_W-1:0]             rotate_shift;
  logic                                          coarse_valid_r;
  logic       [               Z-1:0]             coarse_r;
  logic       [        COARSE_W-1:0]             fine_shift_r;
  logic       [         LAYER_W-1:0]             coarse_layer_r;
  logic                                          coarse_write_r;
  logic                                          fine_valid_r;
  logic       [               Z-1:0]             fine_r;
  logic       [         LAYER_W-1:0]             fine_layer_r;
  logic                                          fine_write_r;
  logic       [               Z-1:0]             sum_r;
  logic       [          MB_MAX-1:0]             row_valid_r;

  // Back-substitution
  logic       [         LAYER_W-1:0]             chain_issue_r;
  logic                                          chain_valid_r;
  logic       [         LAYER_W-1:0]             chain_row_r;
  logic       [               Z-1:0]             parity_r;
  logic       [               Z-1:0]             p0_r;

  // Parity RAM ports
  logic                                          lambda_we;
  logic       [         LAYER_W-1:0]             lambda_waddr;
  logic       [               Z-1:0]             lambda_wdata;
  logic                                          lambda_re;
  logic       [         LAYER_W-1:0]             lambda_raddr;
  logic       [               Z-1:0]             lambda_rdata;
  logic       [               Z-1:0]             lambda;
  logic       [         LAYER_W-1:0]             lambda_row;

  // Rotate so that bit i takes bit (i + shift) mod Z
  function automatic logic [Z-1:0] rotate(logic [Z-1:0] value, int shift);
    return (value >> shift) | (value << (Z - shift));
  endfunction

  // Keep the code shape for the sector
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mb_r <= i_mb;
      x_r  <= i_x;
      m_r  <= i_m;
    end
  end

  // Assemble info columns from the words
  assign column_done = i_word_valid && ((word_count_r[1:0] == 2'd3) || (word_count_r == TX_WORD_W'(DATA_BEATS)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_kill) begin
      word_count_r    <= '0;
      pending_valid_r <= 1'b0;
    end else begin
      if (i_word_valid) begin
        word_count_r <= word_count_r + 1'b1;
      end
      if (column_done) begin
        pending_valid_r <= 1'b1;
      end else if (state_r == ENC_IDLE) begin
        pending_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_word_valid) begin
      assembly_r[word_count_r[1:0]] <= i_word;
    end
    if (column_done) begin
      if (word_count_r == TX_WORD_W'(DATA_BEATS)) begin
        pending_r <= Z'(i_word[CRC_W-1:0]);
      end else begin
        pending_r <= {i_word, assembly_r[2], assembly_r[1], assembly_r[0]};
      end
    end
  end

  // Walk the encoder list
  mk_ram_1r1w #(
      .WIDTH($bits(enc_entry_t)),
      .DEPTH(NNZ_MAX)
  ) u_list (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_enc_we),
      .i_waddr(i_enc_addr),
      .i_wdata(i_enc_entry),
      .i_re   (state_r == ENC_ISSUE),
      .i_raddr(issue_r),
      .o_rdata(entry)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_start) begin
      state_r        <= ENC_IDLE;
      return_valid_r <= 1'b0;
      next_r         <= '0;
      column_r       <= '0;
      issue_r        <= '0;
      drain_r        <= '0;
      chain_issue_r  <= '0;
    end else begin
      return_valid_r <= (state_r == ENC_ISSUE) && !(return_valid_r && entry.last);
      return_addr_r  <= issue_r;
      case (state_r)
        ENC_IDLE: begin
          if (pending_valid_r) begin
            info_r  <= pending_r;
            issue_r <= next_r;
            state_r <= ENC_ISSUE;
          end
        end
        ENC_ISSUE: begin
          issue_r <= issue_r + 1'b1;
          if (return_valid_r && entry.last) begin
            next_r  <= return_addr_r + 1'b1;
            drain_r <= '0;
            state_r <= ENC_DRAIN;
          end
        end
        ENC_DRAIN: begin
          drain_r <= drain_r + 1'b1;
          if (int'(drain_r) == DRAIN_CYCLES - 1) begin
            column_r <= column_r + 1'b1;
            state_r  <= (int'(column_r) == INFO_COLUMNS - 1) ? ENC_ROTATE : ENC_IDLE;
          end
        end
        ENC_ROTATE: begin
          p0_r          <= sum_r;
          chain_issue_r <= '0;
          state_r       <= ENC_CHAIN;
        end
        ENC_CHAIN: begin
          chain_issue_r <= chain_issue_r + 1'b1;
          if (chain_issue_r == mb_r - LAYER_W'(2)) begin
            state_r <= ENC_DONE;
          end
        end
        default: ;
      endcase
    end
  end

  // Feed the rotator from list entries or from p0
  always_comb begin
    rotate_valid = 1'b0;
    rotate_in    = info_r;
    rotate_shift = entry.shift;
    if (state_r == ENC_ISSUE && return_valid_r) begin
      rotate_valid = 1'b1;
    end else if (state_r == ENC_ROTATE) begin
      rotate_valid = 1'b1;
      rotate_in    = sum_r;
      rotate_shift = x_r;
    end
  end

  // Rotate in two stages, coarse then fine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_start) begin
      coarse_valid_r <= 1'b0;
      fine_valid_r   <= 1'b0;
    end else begin
      coarse_valid_r <= rotate_valid;
      fine_valid_r   <= coarse_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rotate_valid) begin
      coarse_r       <= rotate(rotate_in, COARSE * int'(rotate_shift[SHIFT_W-1:COARSE_W]));
      fine_shift_r   <= rotate_shift[COARSE_W-1:0];
      coarse_layer_r <= entry.layer;
      coarse_write_r <= (state_r == ENC_ISSUE);
    end
    if (coarse_valid_r) begin
      fine_r       <= rotate(coarse_r, int'(fine_shift_r));
      fine_layer_r <= coarse_layer_r;
      fine_write_r <= coarse_write_r;
    end
  end

  // Accumulate the layer parities and their sum
  assign lambda_row = chain_valid_r ? chain_row_r : fine_layer_r;
  assign lambda = row_valid_r[lambda_row] ? lambda_rdata : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sum_r       <= '0;
      row_valid_r <= '0;
    end else begin
      if (fine_valid_r && fine_write_r) begin
        sum_r <= sum_r ^ fine_r;
      end
      if (lambda_we) begin
        row_valid_r[lambda_waddr] <= 1'b1;
      end
    end
  end

  // Solve the dual diagonal one layer per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_kill || i_start) begin
      chain_valid_r <= 1'b0;
    end else begin
      chain_valid_r <= (state_r == ENC_CHAIN);
    end
  end

  always_ff @(posedge i_clk) begin
    chain_row_r <= chain_issue_r;
    if (chain_valid_r) begin
      parity_r <= lambda_wdata;
    end
  end

  // Share the parity RAM between accumulation, solution and media
  always_comb begin
    lambda_we    = 1'b0;
    lambda_waddr = fine_layer_r;
    lambda_wdata = lambda ^ fine_r;
    lambda_re    = 1'b0;
    lambda_raddr = coarse_layer_r;
    if (fine_valid_r && fine_write_r) begin
      lambda_we = 1'b1;
    end else if (state_r == ENC_ROTATE) begin
      lambda_we    = 1'b1;
      lambda_waddr = mb_r - 1'b1;
      lambda_wdata = sum_r;
    end else if (chain_valid_r) begin
      lambda_we = 1'b1;
      lambda_waddr = chain_row_r;
      lambda_wdata = lambda ^ ((chain_row_r == '0) ? fine_r : parity_r) ^ ((chain_row_r == m_r) ? p0_r : '0);
    end
    if (coarse_valid_r && coarse_write_r) begin
      lambda_re = 1'b1;
    end else if (state_r == ENC_CHAIN) begin
      lambda_re    = 1'b1;
      lambda_raddr = chain_issue_r;
    end else if (state_r == ENC_DONE) begin
      lambda_re    = i_parity_re;
      lambda_raddr = (i_parity_index == '0) ? mb_r - 1'b1 : i_parity_index - 1'b1;
    end
  end

  mk_ram_1r1w #(
      .WIDTH(Z),
      .DEPTH(MB_MAX)
  ) u_lambda (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (lambda_we),
      .i_waddr(lambda_waddr),
      .i_wdata(lambda_wdata),
      .i_re   (lambda_re),
      .i_raddr(lambda_raddr),
      .o_rdata(lambda_rdata)
  );

  assign o_parity_ready = (state_r == ENC_DONE) && !chain_valid_r;
  assign o_parity = lambda_rdata;

`ifndef SYNTHESIS
  initial begin
    assert (Z == Z_MAX)
    else $fatal(1, "mk_wpath_encoder supports Z = %0d only", Z_MAX);
  end

  a_column_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) column_done |-> (!pending_valid_r || state_r == ENC_IDLE));
  a_no_ram_meeting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lambda_we && lambda_re) |-> (lambda_waddr != lambda_raddr));
  a_list_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ENC_ISSUE) |-> (int'(issue_r) < NNZ_MAX));
  a_parity_read_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_parity_re |-> o_parity_ready);
  a_layer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fine_valid_r && fine_write_r) |-> (fine_layer_r < mb_r));
  a_words_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_word_valid |-> (word_count_r <= TX_WORD_W'(DATA_BEATS)));
`endif

endmodule
