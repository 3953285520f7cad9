// Sector slot buffers and their owner crossbar

module mk_slot_store
  import mk_pkg::*;
  import mk_slot_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter int READERS = 1,
    parameter int ENGINES = 2,
    parameter int BUFFERS = 10,
    parameter int REC_W = 4,
    localparam int BUF_W = $clog2(BUFFERS),
    localparam int ENG_W = (ENGINES > 1) ? $clog2(ENGINES) : 1,
    localparam int SAMPLE_WORD_W = READERS * LANES * SAMPLE_W + LANES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Owner map from the scheduler
    input owner_e [BUFFERS-1:0]            i_owner,
    input logic   [BUFFERS-1:0][REC_W-1:0] i_owner_record,
    input logic   [BUFFERS-1:0][ENG_W-1:0] i_owner_engine,

    // Line writer, samples of each codeword beat
    input logic                                        i_smp_valid,
    input logic                                        i_smp_first,
    input logic [  REC_W-1:0]                          i_smp_record,
    input logic [  BUF_W-1:0]                          i_smp_buffer,
    input logic [READERS-1:0][LANES-1:0][SAMPLE_W-1:0] i_smp_x,
    input logic [  LANES-1:0]                          i_smp_erase,

    // Line writer, first-pass LLRs of each codeword beat
    input logic                        i_llr_valid,
    input logic                        i_llr_first,
    input logic [REC_W-1:0]            i_llr_record,
    input logic [BUF_W-1:0]            i_llr_buffer,
    input logic [LANES-1:0][LLR_W-1:0] i_llr,

    // Parameter area, one word per cycle, and the seed of each buffer
    input  logic                         i_param_valid,
    input  logic [      REC_W-1:0]       i_param_record,
    input  logic [      BUF_W-1:0]       i_param_buffer,
    input  logic [AREA_ADDR_W-1:0]       i_param_addr,
    input  logic [AREA_WORD_W-1:0]       i_param_word,
    output logic [    BUFFERS-1:0][15:0] o_seed,

    // Engines: area, LLR and sample reads, decoded writes
    input  logic [ENGINES-1:0]                    i_eng_prd_valid,
    input  logic [ENGINES-1:0][  AREA_ADDR_W-1:0] i_eng_prd_addr,
    output logic [ENGINES-1:0][  AREA_WORD_W-1:0] o_eng_prd_data,
    input  logic [ENGINES-1:0]                    i_eng_rd_valid,
    input  logic [ENGINES-1:0][   LLR_ADDR_W-1:0] i_eng_rd_addr,
    output logic [ENGINES-1:0][   LLR_WORD_W-1:0] o_eng_rd_data,
    input  logic [ENGINES-1:0]                    i_eng_srd_valid,
    input  logic [ENGINES-1:0][SAMPLE_ADDR_W-1:0] i_eng_srd_addr,
    output logic [ENGINES-1:0][SAMPLE_WORD_W-1:0] o_eng_srd_data,
    input  logic [ENGINES-1:0]                    i_eng_wr_valid,
    input  logic [ENGINES-1:0][        REC_W-1:0] i_eng_wr_record,
    input  logic [ENGINES-1:0][  BITS_ADDR_W-1:0] i_eng_wr_addr,
    input  logic [ENGINES-1:0][  BITS_WORD_W-1:0] i_eng_wr_data,

    // Commit: decoded words with the first-pass signs of the same column
    input  logic                   i_com_rd_valid,
    input  logic [BITS_ADDR_W-1:0] i_com_rd_addr,
    output logic                   o_com_rsp_valid,
    output logic [BITS_WORD_W-1:0] o_com_rsp_bits,
    output logic [BITS_WORD_W-1:0] o_com_rsp_signs,

    // Recovery: area port of the buffers it holds, and result reads by commit
    input  logic                   i_rec_rd_valid,
    input  logic [      BUF_W-1:0] i_rec_rd_buffer,
    input  logic [AREA_ADDR_W-1:0] i_rec_rd_addr,
    output logic [AREA_WORD_W-1:0] o_rec_rd_data,
    input  logic                   i_rec_wr_valid,
    input  logic [      BUF_W-1:0] i_rec_wr_buffer,
    input  logic [AREA_ADDR_W-1:0] i_rec_wr_addr,
    input  logic [AREA_WORD_W-1:0] i_rec_wr_word,
    input  logic                   i_com_rec,
    input  logic [      BUF_W-1:0] i_com_rec_buffer,

    // Writes dropped because the record no longer owns the buffer
    output logic o_dropped
);

  // Buffer held by each engine and by commit, from the owner map
  logic [ENGINES-1:0][BUF_W-1:0] eng_buffer;
  logic [BUF_W-1:0] com_buffer;

  // Line writer positions
  logic [BEAT_IDX_W-1:0] smp_beat_r;
  logic [BEAT_IDX_W-1:0] llr_beat_r;
  logic [Z_MAX-1:0][LLR_W-1:0] stage_r;
  logic stage_write_r;
  logic [LLR_ADDR_W-1:0] stage_addr_r;
  logic [BUF_W-1:0] stage_buffer_r;
  logic [REC_W-1:0] stage_record_r;

  // Owner checks of each writer
  logic smp_ok;
  logic llr_ok;
  logic param_ok;
  logic [ENGINES-1:0] eng_ok;

  // RAM ports of each buffer
  logic [BUFFERS-1:0] smp_en;
  logic [BUFFERS-1:0] smp_we;
  logic [BUFFERS-1:0][SAMPLE_ADDR_W-1:0] smp_addr;
  logic [BUFFERS-1:0][SAMPLE_WORD_W-1:0] smp_wdata;
  logic [BUFFERS-1:0][SAMPLE_WORD_W-1:0] smp_rdata;
  logic [BUFFERS-1:0] llr_en;
  logic [BUFFERS-1:0] llr_we;
  logic [BUFFERS-1:0][LLR_ADDR_W-1:0] llr_addr;
  logic [BUFFERS-1:0][LLR_WORD_W-1:0] llr_rdata;
  logic [BUFFERS-1:0] bits_en;
  logic [BUFFERS-1:0] bits_we;
  logic [BUFFERS-1:0][BITS_ADDR_W-1:0] bits_addr;
  logic [BUFFERS-1:0][BITS_WORD_W-1:0] bits_wdata;
  logic [BUFFERS-1:0][BITS_WORD_W-1:0] bits_rdata;
  logic [BUFFERS-1:0] area_en;
  logic [BUFFERS-1:0] area_we;
  logic [BUFFERS-1:0][AREA_ADDR_W-1:0] area_addr;
  logic [BUFFERS-1:0][AREA_WORD_W-1:0] area_wdata;
  logic [BUFFERS-1:0][AREA_WORD_W-1:0] area_rdata;

  // Read returns
  logic [ENGINES-1:0][BUF_W-1:0] eng_rd_buffer_r;
  logic [ENGINES-1:0][BUF_W-1:0] eng_srd_buffer_r;
  logic [ENGINES-1:0][BUF_W-1:0] eng_prd_buffer_r;
  logic [BUF_W-1:0] com_buffer_r;
  logic [BUF_W-1:0] rec_rd_buffer_r;
  logic [1:0] com_valid_r;
  logic [BUFFERS-1:0][15:0] seed_r;

  // Find the buffer each engine and commit owns
  always_comb begin
    eng_buffer = '0;
    com_buffer = '0;
    for (int b = 0; b < BUFFERS; b++) begin
      if (i_owner[b] == OWN_ENGINE || i_owner[b] == OWN_RJOB) begin
        eng_buffer[i_owner_engine[b]] = BUF_W'(b);
      end
      if (i_owner[b] == OWN_COMMIT && !i_com_rec) begin
        com_buffer = BUF_W'(b);
      end
    end

    // Read a recovery result from the buffer recovery holds
    if (i_com_rec) begin
      com_buffer = i_com_rec_buffer;
    end
  end

  // Accept writes only from the record that owns the buffer
  assign smp_ok = i_owner[i_smp_buffer] == OWN_LINE && i_owner_record[i_smp_buffer] == i_smp_record;
  assign llr_ok = i_owner[stage_buffer_r] == OWN_LINE
      && i_owner_record[stage_buffer_r] == stage_record_r;
  assign param_ok = i_owner[i_param_buffer] == OWN_PARAM
      && i_owner_record[i_param_buffer] == i_param_record;
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      // Accept a job's writes whatever their record, because a job has none
      eng_ok[e] = i_owner_engine[eng_buffer[e]] == ENG_W'(e)
          && ((i_owner[eng_buffer[e]] == OWN_ENGINE
          && i_owner_record[eng_buffer[e]] == i_eng_wr_record[e])
          || i_owner[eng_buffer[e]] == OWN_RJOB);
    end
  end

  assign o_dropped = (i_smp_valid && !smp_ok) || (stage_write_r && !llr_ok)
      || (i_param_valid && !param_ok) || |(i_eng_wr_valid & ~eng_ok);

  // Count sample beats from the codeword's first beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      smp_beat_r <= '0;
    end else if (i_smp_valid) begin
      smp_beat_r <= i_smp_first ? BEAT_IDX_W'(1) : smp_beat_r + 1'b1;
    end
  end

  // Collect 32 LLR beats into one column word, the short column padded as known zeros
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      llr_beat_r <= '0;
      stage_write_r <= 1'b0;
    end else begin
      stage_write_r <= 1'b0;
      if (i_llr_valid) begin
        logic [BEAT_IDX_W-1:0] beat;
        logic [BEAT_IDX_W-1:0] column_beat;
        logic [4:0] slot;
        beat = i_llr_first ? '0 : llr_beat_r;
        column_beat = (beat >= BEAT_IDX_W'(INFO_BEATS)) ? beat - BEAT_IDX_W'(INFO_BEATS) : beat;
        slot = column_beat[4:0];
        llr_beat_r <= beat + 1'b1;
        if (slot == 5'd0) begin
          for (int l = 0; l < Z_MAX; l++) begin
            stage_r[l] <= LLR_KNOWN_ZERO;
          end
        end
        for (int l = 0; l < LANES; l++) begin
          stage_r[LANES*slot+l] <= i_llr[l];
        end
        stage_buffer_r <= i_llr_buffer;
        stage_record_r <= i_llr_record;
        if (beat < BEAT_IDX_W'(INFO_BEATS)) begin
          stage_addr_r  <= LLR_ADDR_W'(beat >> 5);
          stage_write_r <= slot == 5'd31 || beat == BEAT_IDX_W'(INFO_BEATS - 1);
        end else begin
          stage_addr_r  <= LLR_ADDR_W'(INFO_WORDS) + LLR_ADDR_W'(column_beat >> 5);
          stage_write_r <= slot == 5'd31;
        end
      end
    end
  end

  // Route each buffer's ports to its owner
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      logic [ENG_W-1:0] e;
      e = i_owner_engine[b];

      smp_en[b] = 1'b0;
      smp_we[b] = 1'b0;
      smp_addr[b] = '0;
      smp_wdata[b] = {i_smp_erase, i_smp_x};
      llr_en[b] = 1'b0;
      llr_we[b] = 1'b0;
      llr_addr[b] = '0;
      bits_en[b] = 1'b0;
      bits_we[b] = 1'b0;
      bits_addr[b] = '0;
      bits_wdata[b] = i_eng_wr_data[e];
      area_en[b] = 1'b0;
      area_we[b] = 1'b0;
      area_addr[b] = '0;
      area_wdata[b] = i_param_word;

      case (i_owner[b])
        OWN_LINE: begin
          smp_en[b]   = i_smp_valid && smp_ok && i_smp_buffer == BUF_W'(b);
          smp_we[b]   = smp_en[b];
          smp_addr[b] = i_smp_first ? '0 : SAMPLE_ADDR_W'(smp_beat_r);
          llr_en[b]   = stage_write_r && llr_ok && stage_buffer_r == BUF_W'(b);
          llr_we[b]   = llr_en[b];
          llr_addr[b] = stage_addr_r;
        end
        OWN_PARAM: begin
          area_en[b]   = i_param_valid && param_ok && i_param_buffer == BUF_W'(b);
          area_we[b]   = area_en[b];
          area_addr[b] = i_param_addr;
        end
        OWN_ENGINE, OWN_RJOB: begin
          area_en[b] = i_eng_prd_valid[e];
          area_addr[b] = i_eng_prd_addr[e];
          smp_en[b] = i_eng_srd_valid[e];
          smp_addr[b] = i_eng_srd_addr[e];
          llr_en[b] = i_eng_rd_valid[e];
          llr_addr[b] = i_eng_rd_addr[e];
          bits_en[b] = i_eng_wr_valid[e] && eng_ok[e];
          bits_we[b] = bits_en[b];
          bits_addr[b] = i_eng_wr_addr[e];
        end
        OWN_COMMIT: begin
          llr_en[b] = i_com_rd_valid && !i_com_rec;
          llr_addr[b] = LLR_ADDR_W'(i_com_rd_addr);
          bits_en[b] = i_com_rd_valid && !i_com_rec;
          bits_addr[b] = i_com_rd_addr;
        end
        OWN_RECOVERY: begin
          area_wdata[b] = i_rec_wr_word;
          if (i_rec_wr_valid && i_rec_wr_buffer == BUF_W'(b)) begin
            area_en[b]   = 1'b1;
            area_we[b]   = 1'b1;
            area_addr[b] = i_rec_wr_addr;
          end else if (i_rec_rd_valid && i_rec_rd_buffer == BUF_W'(b)) begin
            area_en[b]   = 1'b1;
            area_addr[b] = i_rec_rd_addr;
          end
          llr_en[b] = i_com_rd_valid && i_com_rec && i_com_rec_buffer == BUF_W'(b);
          llr_addr[b] = LLR_ADDR_W'(i_com_rd_addr);
          bits_en[b] = llr_en[b];
          bits_addr[b] = i_com_rd_addr;
        end
        default: begin
        end
      endcase
    end
  end

  // Instantiate the three memories of every buffer
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    mk_ram_1p #(
        .WIDTH(SAMPLE_WORD_W),
        .DEPTH(SAMPLE_WORDS)
    ) u_samples (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (smp_en[b]),
        .i_we   (smp_we[b]),
        .i_addr (smp_addr[b]),
        .i_wdata(smp_wdata[b]),
        .o_rdata(smp_rdata[b])
    );

    mk_ram_1p #(
        .WIDTH(LLR_WORD_W),
        .DEPTH(LLR_WORDS)
    ) u_llr (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (llr_en[b]),
        .i_we   (llr_we[b]),
        .i_addr (llr_addr[b]),
        .i_wdata(stage_r),
        .o_rdata(llr_rdata[b])
    );

    mk_ram_1p #(
        .WIDTH(BITS_WORD_W),
        .DEPTH(DECODED_WORDS)
    ) u_bits (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bits_en[b]),
        .i_we   (bits_we[b]),
        .i_addr (bits_addr[b]),
        .i_wdata(bits_wdata[b]),
        .o_rdata(bits_rdata[b])
    );

    mk_ram_1p #(
        .WIDTH(AREA_WORD_W),
        .DEPTH(AREA_WORDS)
    ) u_area (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (area_en[b]),
        .i_we   (area_we[b]),
        .i_addr (area_addr[b]),
        .i_wdata(area_wdata[b]),
        .o_rdata(area_rdata[b])
    );
  end

  // Return read data two cycles after the request
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENGINES; e++) begin
      eng_rd_buffer_r[e]  <= eng_buffer[e];
      eng_srd_buffer_r[e] <= eng_buffer[e];
      eng_prd_buffer_r[e] <= eng_buffer[e];
      o_eng_prd_data[e]   <= area_rdata[eng_prd_buffer_r[e]];
      o_eng_rd_data[e]    <= llr_rdata[eng_rd_buffer_r[e]];
      o_eng_srd_data[e]   <= smp_rdata[eng_srd_buffer_r[e]];
    end
    com_buffer_r <= com_buffer;
    rec_rd_buffer_r <= i_rec_rd_buffer;
    o_rec_rd_data <= area_rdata[rec_rd_buffer_r];
    o_com_rsp_bits <= bits_rdata[com_buffer_r];
    for (int l = 0; l < Z_MAX; l++) begin
      o_com_rsp_signs[l] <= llr_rdata[com_buffer_r][LLR_W*l+LLR_W-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      com_valid_r <= '0;
    end else begin
      com_valid_r <= {com_valid_r[0], i_com_rd_valid};
    end
  end

  assign o_com_rsp_valid = com_valid_r[1];

  // Keep each buffer's seed for commit beside its area
  always_ff @(posedge i_clk) begin
    if (i_param_valid && param_ok && i_param_addr == '0) begin
      seed_r[i_param_buffer] <= i_param_word[15:0];
    end
    if (i_rec_wr_valid && i_owner[i_rec_wr_buffer] == OWN_RECOVERY && i_rec_wr_addr == '0) begin
      seed_r[i_rec_wr_buffer] <= i_rec_wr_word[15:0];
    end
  end

  assign o_seed = seed_r;

`ifndef SYNTHESIS
  // Count the buffers held by commit and by each engine
  int commit_holders;
  int engine_holders [ENGINES];
  always_comb begin
    commit_holders = 0;
    for (int e = 0; e < ENGINES; e++) begin
      engine_holders[e] = 0;
    end
    for (int b = 0; b < BUFFERS; b++) begin
      if (i_owner[b] == OWN_COMMIT) begin
        commit_holders++;
      end
      if (i_owner[b] == OWN_ENGINE || i_owner[b] == OWN_RJOB) begin
        engine_holders[i_owner_engine[b]]++;
      end
    end
  end

  // Check that commit and every engine hold at most one buffer
  a_one_commit_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit_holders <= 1);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_check
    a_one_engine_buffer :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) engine_holders[e] <= 1);
  end

  // Check that commit reads only while it holds a buffer
  a_commit_owns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_com_rd_valid && !i_com_rec |-> commit_holders == 1);

  // Check that a result read and the recovery area port meet a recovery buffer
  a_result_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_com_rd_valid && i_com_rec |-> i_owner[i_com_rec_buffer] == OWN_RECOVERY);
  a_rec_area_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_wr_valid |-> i_owner[i_rec_wr_buffer] == OWN_RECOVERY);
  a_rec_read_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rec_rd_valid |-> i_owner[i_rec_rd_buffer] == OWN_RECOVERY);

  // Check that an engine reads only while it holds a buffer
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_read_check
    a_engine_owns :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_eng_rd_valid[e] || i_eng_srd_valid[e] || i_eng_prd_valid[e] |-> engine_holders[e] == 1);
  end
`endif

endmodule
