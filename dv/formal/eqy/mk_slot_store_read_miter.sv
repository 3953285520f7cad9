// Slot store against a mutant copy, comparing the data each reader takes

module mk_slot_store_read_miter
  import mk_pkg::*;
  import mk_slot_pkg::*;
  import mk_sched_pkg::*;
#(
    parameter int BUFFERS = 2,
    parameter int ENGINES = 1,
    parameter int REC_W = 4,
    localparam int BUF_W = $clog2(BUFFERS),
    localparam int ENG_W = (ENGINES > 1) ? $clog2(ENGINES) : 1
) (
    input logic                                  i_clk,
    input logic                                  i_rst_n,
    input owner_e [BUFFERS-1:0]                  i_owner,
    input logic   [BUFFERS-1:0][REC_W-1:0]       i_owner_record,
    input logic   [BUFFERS-1:0][ENG_W-1:0]       i_owner_engine,
    input logic                                  i_smp_valid,
    input logic                                  i_smp_first,
    input logic   [REC_W-1:0]                    i_smp_record,
    input logic   [BUF_W-1:0]                    i_smp_buffer,
    input logic   [LANES-1:0][SAMPLE_W-1:0]      i_smp_x,
    input logic   [LANES-1:0]                    i_smp_erase,
    input logic                                  i_llr_valid,
    input logic                                  i_llr_first,
    input logic   [REC_W-1:0]                    i_llr_record,
    input logic   [BUF_W-1:0]                    i_llr_buffer,
    input logic   [LANES-1:0][LLR_W-1:0]         i_llr,
    input logic                                  i_param_valid,
    input logic   [REC_W-1:0]                    i_param_record,
    input logic   [BUF_W-1:0]                    i_param_buffer,
    input logic   [AREA_ADDR_W-1:0]              i_param_addr,
    input logic   [AREA_WORD_W-1:0]              i_param_word,
    input logic   [ENGINES-1:0]                  i_eng_prd_valid,
    input logic   [ENGINES-1:0][AREA_ADDR_W-1:0] i_eng_prd_addr,
    input logic   [ENGINES-1:0]                  i_eng_rd_valid,
    input logic   [ENGINES-1:0][LLR_ADDR_W-1:0]  i_eng_rd_addr,
    input logic   [ENGINES-1:0]                  i_eng_srd_valid,
    input logic   [ENGINES-1:0][SAMPLE_ADDR_W-1:0] i_eng_srd_addr,
    input logic   [ENGINES-1:0]                  i_eng_wr_valid,
    input logic   [ENGINES-1:0][REC_W-1:0]       i_eng_wr_record,
    input logic   [ENGINES-1:0][BITS_ADDR_W-1:0] i_eng_wr_addr,
    input logic   [ENGINES-1:0][BITS_WORD_W-1:0] i_eng_wr_data,
    input logic                                  i_com_rd_valid,
    input logic   [BITS_ADDR_W-1:0]              i_com_rd_addr,
    input logic                                  i_rec_rd_valid,
    input logic   [BUF_W-1:0]                    i_rec_rd_buffer,
    input logic   [AREA_ADDR_W-1:0]              i_rec_rd_addr,
    input logic                                  i_rec_wr_valid,
    input logic   [BUF_W-1:0]                    i_rec_wr_buffer,
    input logic   [AREA_ADDR_W-1:0]              i_rec_wr_addr,
    input logic   [AREA_WORD_W-1:0]              i_rec_wr_word,
    input logic                                  i_com_rec,
    input logic   [BUF_W-1:0]                    i_com_rec_buffer
);

  logic [BUFFERS-1:0][15:0] seed[2];
  logic com_rsp_valid[2];
  logic dropped[2];
  logic first_cycle_r = 1'b1;

  // Data outputs of each copy
  for (genvar c = 0; c < 2; c++) begin : g_copy
    logic [ENGINES-1:0][AREA_WORD_W-1:0] eng_prd_data;
    logic [ENGINES-1:0][LLR_WORD_W-1:0] eng_rd_data;
    logic [ENGINES-1:0][LANES*SAMPLE_W+LANES-1:0] eng_srd_data;
    logic [BITS_WORD_W-1:0] com_rsp_bits;
    logic [BITS_WORD_W-1:0] com_rsp_signs;
    logic [AREA_WORD_W-1:0] rec_rd_data;
  end

  mk_slot_store #(
      .READERS(1),
      .ENGINES(ENGINES),
      .BUFFERS(BUFFERS),
      .REC_W  (REC_W)
  ) u_gold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_owner        (i_owner),
      .i_owner_record (i_owner_record),
      .i_owner_engine (i_owner_engine),
      .i_smp_valid    (i_smp_valid),
      .i_smp_first    (i_smp_first),
      .i_smp_record   (i_smp_record),
      .i_smp_buffer   (i_smp_buffer),
      .i_smp_x        (i_smp_x),
      .i_smp_erase    (i_smp_erase),
      .i_llr_valid    (i_llr_valid),
      .i_llr_first    (i_llr_first),
      .i_llr_record   (i_llr_record),
      .i_llr_buffer   (i_llr_buffer),
      .i_llr          (i_llr),
      .i_param_valid  (i_param_valid),
      .i_param_record (i_param_record),
      .i_param_buffer (i_param_buffer),
      .i_param_addr   (i_param_addr),
      .i_param_word   (i_param_word),
      .o_seed         (seed[0]),
      .i_eng_prd_valid(i_eng_prd_valid),
      .i_eng_prd_addr (i_eng_prd_addr),
      .o_eng_prd_data (g_copy[0].eng_prd_data),
      .i_eng_rd_valid (i_eng_rd_valid),
      .i_eng_rd_addr  (i_eng_rd_addr),
      .o_eng_rd_data  (g_copy[0].eng_rd_data),
      .i_eng_srd_valid(i_eng_srd_valid),
      .i_eng_srd_addr (i_eng_srd_addr),
      .o_eng_srd_data (g_copy[0].eng_srd_data),
      .i_eng_wr_valid (i_eng_wr_valid),
      .i_eng_wr_record(i_eng_wr_record),
      .i_eng_wr_addr  (i_eng_wr_addr),
      .i_eng_wr_data  (i_eng_wr_data),
      .i_com_rd_valid (i_com_rd_valid),
      .i_com_rd_addr  (i_com_rd_addr),
      .o_com_rsp_valid(com_rsp_valid[0]),
      .o_com_rsp_bits (g_copy[0].com_rsp_bits),
      .o_com_rsp_signs(g_copy[0].com_rsp_signs),
      .i_rec_rd_valid (i_rec_rd_valid),
      .i_rec_rd_buffer(i_rec_rd_buffer),
      .i_rec_rd_addr  (i_rec_rd_addr),
      .o_rec_rd_data  (g_copy[0].rec_rd_data),
      .i_rec_wr_valid (i_rec_wr_valid),
      .i_rec_wr_buffer(i_rec_wr_buffer),
      .i_rec_wr_addr  (i_rec_wr_addr),
      .i_rec_wr_word  (i_rec_wr_word),
      .i_com_rec      (i_com_rec),
      .i_com_rec_buffer(i_com_rec_buffer),
      .o_dropped      (dropped[0])
  );

  mk_slot_store_mutant #(
      .READERS(1),
      .ENGINES(ENGINES),
      .BUFFERS(BUFFERS),
      .REC_W  (REC_W)
  ) u_mutant (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_owner        (i_owner),
      .i_owner_record (i_owner_record),
      .i_owner_engine (i_owner_engine),
      .i_smp_valid    (i_smp_valid),
      .i_smp_first    (i_smp_first),
      .i_smp_record   (i_smp_record),
      .i_smp_buffer   (i_smp_buffer),
      .i_smp_x        (i_smp_x),
      .i_smp_erase    (i_smp_erase),
      .i_llr_valid    (i_llr_valid),
      .i_llr_first    (i_llr_first),
      .i_llr_record   (i_llr_record),
      .i_llr_buffer   (i_llr_buffer),
      .i_llr          (i_llr),
      .i_param_valid  (i_param_valid),
      .i_param_record (i_param_record),
      .i_param_buffer (i_param_buffer),
      .i_param_addr   (i_param_addr),
      .i_param_word   (i_param_word),
      .o_seed         (seed[1]),
      .i_eng_prd_valid(i_eng_prd_valid),
      .i_eng_prd_addr (i_eng_prd_addr),
      .o_eng_prd_data (g_copy[1].eng_prd_data),
      .i_eng_rd_valid (i_eng_rd_valid),
      .i_eng_rd_addr  (i_eng_rd_addr),
      .o_eng_rd_data  (g_copy[1].eng_rd_data),
      .i_eng_srd_valid(i_eng_srd_valid),
      .i_eng_srd_addr (i_eng_srd_addr),
      .o_eng_srd_data (g_copy[1].eng_srd_data),
      .i_eng_wr_valid (i_eng_wr_valid),
      .i_eng_wr_record(i_eng_wr_record),
      .i_eng_wr_addr  (i_eng_wr_addr),
      .i_eng_wr_data  (i_eng_wr_data),
      .i_com_rd_valid (i_com_rd_valid),
      .i_com_rd_addr  (i_com_rd_addr),
      .o_com_rsp_valid(com_rsp_valid[1]),
      .o_com_rsp_bits (g_copy[1].com_rsp_bits),
      .o_com_rsp_signs(g_copy[1].com_rsp_signs),
      .i_rec_rd_valid (i_rec_rd_valid),
      .i_rec_rd_buffer(i_rec_rd_buffer),
      .i_rec_rd_addr  (i_rec_rd_addr),
      .o_rec_rd_data  (g_copy[1].rec_rd_data),
      .i_rec_wr_valid (i_rec_wr_valid),
      .i_rec_wr_buffer(i_rec_wr_buffer),
      .i_rec_wr_addr  (i_rec_wr_addr),
      .i_rec_wr_word  (i_rec_wr_word),
      .i_com_rec      (i_com_rec),
      .i_com_rec_buffer(i_com_rec_buffer),
      .o_dropped      (dropped[1])
  );

  // Start both copies in reset
  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
  end

  // Readers keep the rules that the slot store asserts: an engine or commit reads only while it
  // holds one buffer, and result reads and recovery reads and writes meet a recovery buffer
  logic [ENGINES-1:0] engine_holds;
  int engine_holders[ENGINES];
  int commit_holders;

  always_comb begin
    commit_holders = 0;
    for (int e = 0; e < ENGINES; e++) begin
      engine_holders[e] = 0;
    end
    for (int b = 0; b < BUFFERS; b++) begin
      if (i_owner[b] == OWN_COMMIT) commit_holders++;
      for (int e = 0; e < ENGINES; e++) begin
        if ((i_owner[b] == OWN_ENGINE || i_owner[b] == OWN_RJOB) && i_owner_engine[b] == ENG_W'(e))
          engine_holders[e]++;
      end
    end
    for (int e = 0; e < ENGINES; e++) begin
      engine_holds[e] = engine_holders[e] == 1;
    end
  end

  always_comb begin
    if (!first_cycle_r && i_rst_n) begin
      assume (commit_holders <= 1);
      for (int e = 0; e < ENGINES; e++) begin
        assume (engine_holders[e] <= 1);
        assume (!(i_eng_rd_valid[e] || i_eng_srd_valid[e] || i_eng_prd_valid[e]) || engine_holds[e]);
      end
      assume (!(i_com_rd_valid && !i_com_rec) || commit_holders == 1);
      assume (!(i_com_rd_valid && i_com_rec) || i_owner[i_com_rec_buffer] == OWN_RECOVERY);
      assume (!i_rec_wr_valid || i_owner[i_rec_wr_buffer] == OWN_RECOVERY);
      assume (!i_rec_rd_valid || i_owner[i_rec_rd_buffer] == OWN_RECOVERY);
    end
  end

  // Equal reads of equal RAM contents return equal words
  for (genvar b = 0; b < BUFFERS; b++) begin : g_read
    always_comb begin
      if (u_gold.g_buffer[b].u_samples.read_r && u_mutant.g_buffer[b].u_samples.read_r
          && u_gold.g_buffer[b].u_samples.raddr_r == u_mutant.g_buffer[b].u_samples.raddr_r)
        assume (u_gold.g_buffer[b].u_samples.rdata_r == u_mutant.g_buffer[b].u_samples.rdata_r);
      if (u_gold.g_buffer[b].u_llr.read_r && u_mutant.g_buffer[b].u_llr.read_r
          && u_gold.g_buffer[b].u_llr.raddr_r == u_mutant.g_buffer[b].u_llr.raddr_r)
        assume (u_gold.g_buffer[b].u_llr.rdata_r == u_mutant.g_buffer[b].u_llr.rdata_r);
      if (u_gold.g_buffer[b].u_bits.read_r && u_mutant.g_buffer[b].u_bits.read_r
          && u_gold.g_buffer[b].u_bits.raddr_r == u_mutant.g_buffer[b].u_bits.raddr_r)
        assume (u_gold.g_buffer[b].u_bits.rdata_r == u_mutant.g_buffer[b].u_bits.rdata_r);
      if (u_gold.g_buffer[b].u_area.read_r && u_mutant.g_buffer[b].u_area.read_r
          && u_gold.g_buffer[b].u_area.raddr_r == u_mutant.g_buffer[b].u_area.raddr_r)
        assume (u_gold.g_buffer[b].u_area.rdata_r == u_mutant.g_buffer[b].u_area.rdata_r);
    end
  end

  // Compare every RAM write, which fixes what each RAM holds
  logic writes_match;

  always_comb begin
    writes_match = 1'b1;
    for (int b = 0; b < BUFFERS; b++) begin
      if (u_gold.smp_en[b] && u_gold.smp_we[b] || u_mutant.smp_en[b] && u_mutant.smp_we[b]) begin
        if (!(u_gold.smp_en[b] && u_mutant.smp_en[b] && u_gold.smp_we[b] && u_mutant.smp_we[b]
            && u_gold.smp_addr[b] == u_mutant.smp_addr[b] && u_gold.smp_wdata[b] == u_mutant.smp_wdata[b]))
          writes_match = 1'b0;
      end
      if (u_gold.llr_en[b] && u_gold.llr_we[b] || u_mutant.llr_en[b] && u_mutant.llr_we[b]) begin
        if (!(u_gold.llr_en[b] && u_mutant.llr_en[b] && u_gold.llr_we[b] && u_mutant.llr_we[b]
            && u_gold.llr_addr[b] == u_mutant.llr_addr[b] && u_gold.stage_r == u_mutant.stage_r))
          writes_match = 1'b0;
      end
      if (u_gold.bits_en[b] && u_gold.bits_we[b] || u_mutant.bits_en[b] && u_mutant.bits_we[b]) begin
        if (!(u_gold.bits_en[b] && u_mutant.bits_en[b] && u_gold.bits_we[b] && u_mutant.bits_we[b]
            && u_gold.bits_addr[b] == u_mutant.bits_addr[b] && u_gold.bits_wdata[b] == u_mutant.bits_wdata[b]))
          writes_match = 1'b0;
      end
      if (u_gold.area_en[b] && u_gold.area_we[b] || u_mutant.area_en[b] && u_mutant.area_we[b]) begin
        if (!(u_gold.area_en[b] && u_mutant.area_en[b] && u_gold.area_we[b] && u_mutant.area_we[b]
            && u_gold.area_addr[b] == u_mutant.area_addr[b] && u_gold.area_wdata[b] == u_mutant.area_wdata[b]))
          writes_match = 1'b0;
      end
    end
  end

  // Mark the cycle in which each reader takes the word of its own read
  logic [ENGINES-1:0][1:0] eng_rd_q;
  logic [ENGINES-1:0][1:0] eng_srd_q;
  logic [ENGINES-1:0][1:0] eng_prd_q;
  logic [1:0] rec_rd_q;

  always_ff @(posedge i_clk) begin
    if (first_cycle_r || !i_rst_n) begin
      eng_rd_q  <= '0;
      eng_srd_q <= '0;
      eng_prd_q <= '0;
      rec_rd_q  <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        eng_rd_q[e]  <= {eng_rd_q[e][0], i_eng_rd_valid[e]};
        eng_srd_q[e] <= {eng_srd_q[e][0], i_eng_srd_valid[e]};
        eng_prd_q[e] <= {eng_prd_q[e][0], i_eng_prd_valid[e]};
      end
      rec_rd_q <= {rec_rd_q[0], i_rec_rd_valid && !i_rec_wr_valid};
    end
  end

  // Compare the outputs, the data words only where a reader takes them
  logic outputs_match;

  always_comb begin
    outputs_match = (seed[0] == seed[1]) && (com_rsp_valid[0] == com_rsp_valid[1])
        && (dropped[0] == dropped[1]);
    for (int e = 0; e < ENGINES; e++) begin
      if (eng_rd_q[e][1] && g_copy[0].eng_rd_data[e] != g_copy[1].eng_rd_data[e]) outputs_match = 1'b0;
      if (eng_srd_q[e][1] && g_copy[0].eng_srd_data[e] != g_copy[1].eng_srd_data[e])
        outputs_match = 1'b0;
      if (eng_prd_q[e][1] && g_copy[0].eng_prd_data[e] != g_copy[1].eng_prd_data[e])
        outputs_match = 1'b0;
    end
    if (com_rsp_valid[0] && (g_copy[0].com_rsp_bits != g_copy[1].com_rsp_bits
        || g_copy[0].com_rsp_signs != g_copy[1].com_rsp_signs))
      outputs_match = 1'b0;
    if (rec_rd_q[1] && g_copy[0].rec_rd_data != g_copy[1].rec_rd_data) outputs_match = 1'b0;
  end

  always_comb begin
    if (!first_cycle_r) begin
      assert (writes_match && outputs_match);
    end
  end

  // Compare the registers of the two copies
  logic state_match;

  always_comb begin
    state_match = (u_gold.smp_beat_r == u_mutant.smp_beat_r)
        && (u_gold.llr_beat_r == u_mutant.llr_beat_r) && (u_gold.stage_r == u_mutant.stage_r)
        && (u_gold.stage_write_r == u_mutant.stage_write_r)
        && (u_gold.stage_addr_r == u_mutant.stage_addr_r)
        && (u_gold.stage_buffer_r == u_mutant.stage_buffer_r)
        && (u_gold.stage_record_r == u_mutant.stage_record_r)
        && (u_gold.eng_rd_buffer_r == u_mutant.eng_rd_buffer_r)
        && (u_gold.eng_srd_buffer_r == u_mutant.eng_srd_buffer_r)
        && (u_gold.eng_prd_buffer_r == u_mutant.eng_prd_buffer_r)
        && (u_gold.com_buffer_r == u_mutant.com_buffer_r)
        && (u_gold.rec_rd_buffer_r == u_mutant.rec_rd_buffer_r)
        && (u_gold.com_valid_r == u_mutant.com_valid_r) && (u_gold.seed_r == u_mutant.seed_r);
  end

  // Both copies power up in the same state, whatever it is
  always_comb begin
    if (first_cycle_r) begin
      assume (state_match);
    end
  end

  // Helper invariant: the registers of the two copies match
  always_comb begin
    assert (state_match);
  end

endmodule
