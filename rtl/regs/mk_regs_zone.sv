// Zone set storage and broadcast

module mk_regs_zone
  import mk_pkg::*;
  import mk_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Gate edge and the restore bits
    input logic             i_bcast_start,
    input logic [SET_W-1:0] i_bcast_set,
    input logic [ SETS-1:0] i_restore,

    // APB zone accesses, already decoded
    input  logic                  i_zone_write,
    input  logic                  i_zone_read,
    input  logic                  i_zone_work,
    input  logic [     SET_W-1:0] i_zone_set,
    input  logic [ZROW_IDX_W-1:0] i_zone_row,
    input  logic [           1:0] i_zone_word,
    input  logic [APB_DATA_W-1:0] i_wdata,
    output logic [APB_DATA_W-1:0] o_zone_rdata,
    output logic                  o_bcast_read,
    output logic [      SETS-1:0] o_written_any,

    // Row broadcast and the copy each adaptive row came from
    output zrow_t o_zrow,
    output logic  o_zrow_work,

    // Working copy write-back from adaptation
    input  logic                  i_wb_valid,
    output logic                  o_wb_ready,
    input  logic [     SET_W-1:0] i_wb_set,
    input  logic [ZROW_IDX_W-1:0] i_wb_row,
    input  logic [    ZROW_W-1:0] i_wb_data
);

  localparam int WORK_DEPTH = SETS * WORK_PAIRS;
  localparam int WORK_ADDR_W = $clog2(WORK_DEPTH);
  localparam int PROG_DEPTH = SETS * ZPAIRS;
  localparam int PROG_ADDR_W = $clog2(PROG_DEPTH);
  localparam int WORDS = ZROW_W / APB_DATA_W;

  // APB addresses and read data select
  logic [PROG_ADDR_W-1:0]                                  zone_prog_addr;
  logic [WORK_ADDR_W-1:0]                                  zone_work_addr;
  logic                                                    rsel_work_r;
  logic                                                    rsel_parity_r;
  logic [            1:0]                                  rsel_word_r;
  logic [       SETS-1:0][      ZROWS-1:0]                 written_r;

  // Broadcast state
  logic                                                    out_active_r;
  logic [ ZROW_IDX_W-1:0]                                  out_row_r;
  logic [      SET_W-1:0]                                  bcast_set_r;
  logic [      SET_W-1:0]                                  bcast_set;
  logic                                                    bcast_read;
  logic [            3:0]                                  bcast_pair;
  logic [            1:0]                                  use_prog_r;
  logic [            1:0]                                  use_prog;
  logic [            1:0]                                  copy_r;
  logic [            3:0]                                  copy_pair_r;
  logic [     ZROW_W-1:0]                                  hold_r;
  logic [     ZROW_W-1:0]                                  even_row;

  // Zone RAM ports
  logic                                                    prog_re;
  logic [PROG_ADDR_W-1:0]                                  prog_raddr;
  logic [            1:0][      WORDS-1:0]                 prog_we;
  logic [            1:0][      WORDS-1:0][APB_DATA_W-1:0] prog_rdata;
  logic                                                    work_re;
  logic [WORK_ADDR_W-1:0]                                  work_raddr;
  logic [            1:0]                                  work_we;
  logic [            1:0][WORK_ADDR_W-1:0]                 work_waddr;
  logic [            1:0][     ZROW_W-1:0]                 work_wdata;
  logic [            1:0][     ZROW_W-1:0]                 work_rdata;
  logic [            1:0][     ZROW_W-1:0]                 prog_row;

  // Write-back
  logic                                                    wb_take;
  logic                                                    wb_write;

  function automatic logic pair_adaptive(input logic [3:0] pair);
    return ZROW_ADAPTIVE[{pair, 1'b0}] || ZROW_ADAPTIVE[{pair, 1'b1}];
  endfunction

  function automatic logic [WORK_ADDR_W-1:0] work_address(input logic [SET_W-1:0] set,
                                                          input logic [3:0] pair);
    return WORK_ADDR_W'(set) * WORK_ADDR_W'(WORK_PAIRS) + WORK_ADDR_W'(WORK_PAIR[pair]);
  endfunction

  assign zone_prog_addr = {i_zone_set, i_zone_row[4:1]};
  assign zone_work_addr = work_address(i_zone_set, i_zone_row[4:1]);

  // Select the word of an APB zone read
  always_ff @(posedge i_clk) begin
    if (i_zone_read) begin
      rsel_work_r   <= i_zone_work;
      rsel_parity_r <= i_zone_row[0];
      rsel_word_r   <= i_zone_word;
    end
  end

  // Pick the addressed word from the zone RAM outputs
  always_comb begin
    o_zone_rdata = prog_rdata[rsel_parity_r][rsel_word_r];
    if (rsel_work_r) begin
      o_zone_rdata = work_rdata[rsel_parity_r][rsel_word_r*APB_DATA_W+:APB_DATA_W];
    end
  end

  // Mark every adaptive row as written at reset, so that the first gate on a set
  // loads its programmed copy
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SETS; s++) begin
      for (int r = 0; r < ZROWS; r++) begin
        if (!ZROW_ADAPTIVE[r]) begin
          written_r[s][r] <= 1'b0;
        end else if (!i_rst_n) begin
          written_r[s][r] <= 1'b1;
        end else if (i_zone_write && (int'(i_zone_set) == s) && (int'(i_zone_row) == r)) begin
          written_r[s][r] <= 1'b1;
        end else if (bcast_read && (int'(bcast_set) == s) && (r / 2 == int'(bcast_pair))) begin
          written_r[s][r] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      o_written_any[s] = written_r[s] != '0;
    end
  end

  // Read pair p in cycle t+1+2p, so that row k leaves in cycle t+2+k
  assign bcast_read = i_bcast_start || (out_active_r && out_row_r[0] && (out_row_r != '1));
  assign bcast_set  = i_bcast_start ? i_bcast_set : bcast_set_r;
  assign bcast_pair = i_bcast_start ? 4'd0 : out_row_r[4:1] + 1'b1;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      use_prog[p] = !ZROW_ADAPTIVE[{bcast_pair, 1'(p)}] || i_restore[bcast_set]
          || written_r[bcast_set][{bcast_pair, 1'(p)}];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_active_r <= 1'b0;
      out_row_r <= '0;
      bcast_set_r <= '0;
      copy_r <= '0;
    end else begin
      if (i_bcast_start) begin
        out_active_r <= 1'b1;
        out_row_r <= '0;
        bcast_set_r <= i_bcast_set;
      end else if (out_active_r) begin
        out_row_r <= out_row_r + 1'b1;
        if (out_row_r == '1) begin
          out_active_r <= 1'b0;
        end
      end
      for (int p = 0; p < 2; p++) begin
        copy_r[p] <= bcast_read && use_prog[p] && ZROW_ADAPTIVE[{bcast_pair, 1'(p)}];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (bcast_read) begin
      use_prog_r  <= use_prog;
      copy_pair_r <= bcast_pair;
    end
  end

  // Assemble rows from the zone RAMs
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int w = 0; w < WORDS; w++) begin
        prog_row[p][w*APB_DATA_W+:APB_DATA_W] = prog_rdata[p][w];
      end
    end
  end

  assign even_row = use_prog_r[0] ? prog_row[0] : work_rdata[0];

  always_ff @(posedge i_clk) begin
    if (out_active_r && !out_row_r[0]) begin
      hold_r <= use_prog_r[1] ? prog_row[1] : work_rdata[1];
    end
  end

  always_comb begin
    o_zrow.valid = out_active_r;
    o_zrow.set   = bcast_set_r;
    o_zrow.index = out_row_r;
    o_zrow.data  = out_row_r[0] ? hold_r : even_row;
  end

  // Flag an adaptive row sent from the working copy
  assign o_zrow_work = out_active_r && ZROW_ADAPTIVE[out_row_r] && !use_prog_r[out_row_r[0]];

  // Share the zone RAM read port between the broadcast and APB
  always_comb begin
    prog_re = 1'b0;
    work_re = 1'b0;
    prog_raddr = zone_prog_addr;
    work_raddr = zone_work_addr;
    if (bcast_read) begin
      prog_re = 1'b1;
      work_re = pair_adaptive(bcast_pair);
      prog_raddr = {bcast_set, bcast_pair};
      work_raddr = work_address(bcast_set, bcast_pair);
    end else if (i_zone_read) begin
      prog_re = 1'b1;
      work_re = pair_adaptive(i_zone_row[4:1]);
    end
  end

  // Write the programmed copy one word at a time
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int w = 0; w < WORDS; w++) begin
        prog_we[p][w] = i_zone_write && (i_zone_row[0] == 1'(p)) && (i_zone_word == 2'(w));
      end
    end
  end

  // Write the working copy from the broadcast copy or from write-back
  assign o_wb_ready = !out_active_r && !i_bcast_start;
  assign wb_take = i_wb_valid && o_wb_ready;
  assign wb_write = wb_take && ZROW_ADAPTIVE[i_wb_row] && !written_r[i_wb_set][i_wb_row];

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      work_we[p] = copy_r[p];
      work_waddr[p] = work_address(bcast_set_r, copy_pair_r);
      work_wdata[p] = prog_row[p];
      if (wb_write && (i_wb_row[0] == 1'(p))) begin
        work_we[p] = 1'b1;
        work_waddr[p] = work_address(i_wb_set, i_wb_row[4:1]);
        work_wdata[p] = i_wb_data;
      end
    end
  end

  // Zone RAMs
  for (genvar p = 0; p < 2; p++) begin : g_bank
    for (genvar w = 0; w < WORDS; w++) begin : g_word
      mk_ram_1r1w #(
          .WIDTH(APB_DATA_W),
          .DEPTH(PROG_DEPTH)
      ) u_prog (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_we   (prog_we[p][w]),
          .i_waddr(zone_prog_addr),
          .i_wdata(i_wdata),
          .i_re   (prog_re),
          .i_raddr(prog_raddr),
          .o_rdata(prog_rdata[p][w])
      );
    end

    mk_ram_1r1w #(
        .WIDTH(ZROW_W),
        .DEPTH(WORK_DEPTH)
    ) u_work (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (work_we[p]),
        .i_waddr(work_waddr[p]),
        .i_wdata(work_wdata[p]),
        .i_re   (work_re),
        .i_raddr(work_raddr),
        .o_rdata(work_rdata[p])
    );
  end


  assign o_bcast_read = bcast_read;

`ifndef SYNTHESIS
  // The broadcast never restarts while it runs, because accepted edges are 64 cycles apart
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bcast_start |-> !out_active_r);

  // Rows leave in order, one per cycle
  a_row_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_active_r && (out_row_r != '1) |=> out_active_r && (out_row_r == $past(
      out_row_r
  ) + 1'b1));

  // Write-back waits for the broadcast
  a_wb_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_write |-> copy_r == '0);
`endif

endmodule
