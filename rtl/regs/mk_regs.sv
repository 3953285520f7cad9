// Register block and zone sets

module mk_regs
  import mk_pkg::*;
  import mk_regs_pkg::*;
#(
    parameter int READERS = 1,
    parameter int ENGINES = 2,
    parameter int SLOTS = 8,
    parameter int RECOVERY_SLOTS = 2,
    parameter int Z = 256
) (
    input logic i_clk,
    input logic i_rst_n,

    // APB4 slave
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,

    // Gate events
    input logic             i_bcast_start,
    input logic [SET_W-1:0] i_bcast_set,
    input logic             i_gate_overlap,
    input logic             i_gate_close,
    input logic             i_gate_refused,

    // Zone row broadcast
    output zrow_t o_zrow,

    // Working copy write-back from adaptation
    input  logic                  i_wb_valid,
    output logic                  o_wb_ready,
    input  logic [     SET_W-1:0] i_wb_set,
    input  logic [ZROW_IDX_W-1:0] i_wb_row,
    input  logic [    ZROW_W-1:0] i_wb_data,

    // Code loader
    input  logic               i_busy,
    output logic               o_code_valid,
    output logic [LAYER_W-1:0] o_code_mb,
    output logic [  COL_W-1:0] o_code_nb,
    output logic [  COL_W-1:0] o_code_k,
    output logic [SHIFT_W-1:0] o_code_x,
    output logic [LAYER_W-1:0] o_code_m,
    output logic               o_dec_we,
    output logic [  NNZ_W-1:0] o_dec_addr,
    output logic [ENTRY_W-1:0] o_dec_entry,
    output logic               o_enc_we,
    output logic [  NNZ_W-1:0] o_enc_addr,
    output logic [ENTRY_W-1:0] o_enc_entry,

    // Scheduler events
    input logic             i_overrun,
    input logic [TAG_W-1:0] i_overrun_tag,
    input logic             i_forced,

    // Sector statistics and write status
    input logic          i_stat_valid,
    input status_beat_t  i_stat,
    input logic          i_wstat_valid,
    input write_status_t i_wstat,
    input logic          i_wgate_drop,

    output logic o_irq
);

  localparam int WORK_DEPTH = SETS * WORK_PAIRS;
  localparam int WORK_ADDR_W = $clog2(WORK_DEPTH);
  localparam int PROG_DEPTH = SETS * ZPAIRS;
  localparam int PROG_ADDR_W = $clog2(PROG_DEPTH);
  localparam int WORDS = ZROW_W / APB_DATA_W;
  localparam int STATS_LEVEL_W = $clog2(STATS_DEPTH + 1);
  localparam int WSTAT_LEVEL_W = $clog2(WSTAT_DEPTH + 1);
  localparam int WSTAT_W = $bits(write_status_t);
  localparam int STAT_W = $bits(status_beat_t);
  localparam int COUNT_FIELD_W = 16;

  localparam logic [31:0] CONFIG_VALUE = {
    4'd0, 4'($clog2(Z)), 4'd0, 4'(RECOVERY_SLOTS), 3'd0, 5'(SLOTS), 4'(ENGINES), 4'(READERS)
  };
  localparam logic [31:0] IRQ_MASK = 32'h0000_03FF;

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_CTRL,
    REGION_PROG,
    REGION_WORK,
    REGION_DEC,
    REGION_ENC
  } region_e;

  // APB access state
  logic                                                         run_r;
  logic                                                         setup;
  logic                                                         access;
  logic                                                         access_r;
  logic                                                         early_r;
  logic                                                         late_r;
  logic                                                         error_r;
  logic    [   APB_DATA_W-1:0]                                  rdata_r;
  logic    [   APB_DATA_W-1:0]                                  rdata;
  logic                                                         error;
  region_e                                                      region;
  logic    [              7:0]                                  offset;
  logic    [        SET_W-1:0]                                  zone_set;
  logic    [   ZROW_IDX_W-1:0]                                  zone_row;
  logic    [              1:0]                                  zone_word;
  logic    [  PROG_ADDR_W-1:0]                                  zone_prog_addr;
  logic    [  WORK_ADDR_W-1:0]                                  zone_work_addr;
  logic                                                         zone_adaptive;
  logic    [              9:0]                                  entry_index;
  logic                                                         write_ok;
  logic                                                         read_ok;
  logic                                                         zone_read;
  logic                                                         zone_read_early;
  logic                                                         zone_read_late;
  logic                                                         zone_write;

  // Read data select for zone reads
  logic                                                         rsel_work_r;
  logic                                                         rsel_parity_r;
  logic    [              1:0]                                  rsel_word_r;
  logic                                                         rsel_work;
  logic    [   APB_DATA_W-1:0]                                  zone_rdata;

  // Control registers
  logic    [   APB_DATA_W-1:0]                                  scratch_r;
  logic    [       ERRORS-1:0]                                  errors_r;
  logic    [       ERRORS-1:0]                                  errors_set;
  logic    [              9:0]                                  irq_enable_r;
  logic    [              9:0]                                  irq_cause;
  logic                                                         irq_r;
  logic    [         SETS-1:0]                                  restore_r;
  logic    [COUNT_FIELD_W-1:0]                                  overrun_count_r;
  logic    [        TAG_W-1:0]                                  overrun_tag_r;
  logic    [COUNT_FIELD_W-1:0]                                  forced_count_r;
  logic    [         SETS-1:0][      ZROWS-1:0]                 written_r;
  logic    [         SETS-1:0]                                  written_any;

  // Loader requests
  logic                                                         load_req;
  logic                                                         commit_req;
  logic                                                         shape_we;
  logic                                                         dec_we;
  logic                                                         enc_we;
  logic                                                         loader_refused;
  logic                                                         loading;
  logic                                                         checking;
  logic                                                         started;
  logic    [        NNZ_W-1:0]                                  dec_count;
  logic    [        NNZ_W-1:0]                                  enc_count;
  logic    [      CHECK_W-1:0]                                  code_error;

  // FIFOs
  logic                                                         stats_in_ready;
  logic                                                         stats_out_valid;
  logic                                                         stats_pop;
  logic    [       STAT_W-1:0]                                  stats_head;
  logic    [STATS_LEVEL_W-1:0]                                  stats_level;
  logic                                                         wstat_in_ready;
  logic                                                         wstat_out_valid;
  logic                                                         wstat_pop;
  logic    [      WSTAT_W-1:0]                                  wstat_head;
  logic    [WSTAT_LEVEL_W-1:0]                                  wstat_level;

  // Broadcast state
  logic                                                         out_active_r;
  logic    [   ZROW_IDX_W-1:0]                                  out_row_r;
  logic    [        SET_W-1:0]                                  bcast_set_r;
  logic    [        SET_W-1:0]                                  bcast_set;
  logic                                                         bcast_read;
  logic    [              3:0]                                  bcast_pair;
  logic    [              1:0]                                  use_prog_r;
  logic    [              1:0]                                  use_prog;
  logic    [              1:0]                                  copy_r;
  logic    [              3:0]                                  copy_pair_r;
  logic    [       ZROW_W-1:0]                                  hold_r;
  logic    [       ZROW_W-1:0]                                  even_row;

  // Zone RAM ports
  logic                                                         prog_re;
  logic    [  PROG_ADDR_W-1:0]                                  prog_raddr;
  logic    [              1:0][      WORDS-1:0]                 prog_we;
  logic    [              1:0][      WORDS-1:0][APB_DATA_W-1:0] prog_rdata;
  logic                                                         work_re;
  logic    [  WORK_ADDR_W-1:0]                                  work_raddr;
  logic    [              1:0]                                  work_we;
  logic    [              1:0][WORK_ADDR_W-1:0]                 work_waddr;
  logic    [              1:0][     ZROW_W-1:0]                 work_wdata;
  logic    [              1:0][     ZROW_W-1:0]                 work_rdata;
  logic    [              1:0][     ZROW_W-1:0]                 prog_row;

  // Write-back
  logic                                                         wb_take;
  logic                                                         wb_write;

  function automatic logic pair_adaptive(input logic [3:0] pair);
    return ZROW_ADAPTIVE[{pair, 1'b0}] || ZROW_ADAPTIVE[{pair, 1'b1}];
  endfunction

  function automatic logic [WORK_ADDR_W-1:0] work_address(input logic [SET_W-1:0] set,
                                                          input logic [3:0] pair);
    return WORK_ADDR_W'(set) * WORK_ADDR_W'(WORK_PAIRS) + WORK_ADDR_W'(WORK_PAIR[pair]);
  endfunction

  // Decode the APB address
  assign setup = run_r && i_psel && !i_penable;
  assign access = run_r && i_psel && i_penable && !access_r;
  assign offset = i_paddr[7:0];
  assign zone_set = i_paddr[12:9];
  assign zone_row = i_paddr[8:4];
  assign zone_word = i_paddr[3:2];
  assign zone_prog_addr = {zone_set, zone_row[4:1]};
  assign zone_work_addr = work_address(zone_set, zone_row[4:1]);
  assign zone_adaptive = ZROW_ADAPTIVE[zone_row];
  assign entry_index = i_paddr[11:2];

  always_comb begin
    region = REGION_NONE;
    if (i_paddr[1:0] != 2'b00) begin
      region = REGION_NONE;
    end else if (i_paddr[15:8] == 8'h00) begin
      region = REGION_CTRL;
    end else if (i_paddr[15:13] == 3'b001) begin
      region = REGION_PROG;
    end else if (i_paddr[15:13] == 3'b010) begin
      region = REGION_WORK;
    end else if ((i_paddr[15:12] == 4'h8) && (int'(entry_index) < NNZ_MAX)) begin
      region = REGION_DEC;
    end else if ((i_paddr[15:12] == 4'hA) && (int'(entry_index) < NNZ_MAX)) begin
      region = REGION_ENC;
    end
  end

  // Check the access and select read data
  always_comb begin
    read_ok = 1'b0;
    write_ok = 1'b0;
    rdata = '0;
    case (region)
      REGION_CTRL: begin
        case (offset)
          REG_ID: begin
            read_ok = 1'b1;
            rdata   = ID_VALUE;
          end
          REG_CONFIG: begin
            read_ok = 1'b1;
            rdata   = CONFIG_VALUE;
          end
          REG_SCRATCH: begin
            read_ok  = 1'b1;
            write_ok = 1'b1;
            rdata    = scratch_r;
          end
          REG_CODE_CTRL: begin
            write_ok = (!i_pwdata[0] && i_pwdata[1]) ? (loading && !checking) : 1'b1;
          end
          REG_CODE_SHAPE: begin
            read_ok  = 1'b1;
            write_ok = loading && !checking && !started;
            rdata    = {16'd0, o_code_nb, 3'd0, o_code_mb};
          end
          REG_CODE_STATUS: begin
            read_ok = 1'b1;
            rdata = {4'd0, enc_count, dec_count, code_error, 1'b0, checking, loading, o_code_valid};
          end
          REG_CODE_PARAM: begin
            read_ok = 1'b1;
            rdata   = {11'd0, o_code_m, o_code_x, o_code_k};
          end
          REG_ERRORS: begin
            read_ok  = 1'b1;
            write_ok = 1'b1;
            rdata    = 32'(errors_r);
          end
          REG_IRQ_ENABLE: begin
            read_ok  = 1'b1;
            write_ok = 1'b1;
            rdata    = 32'(irq_enable_r);
          end
          REG_IRQ_STATUS: begin
            read_ok = 1'b1;
            rdata   = 32'(irq_cause);
          end
          REG_OVERRUN: begin
            read_ok = 1'b1;
            rdata   = {overrun_tag_r, overrun_count_r};
          end
          REG_FORCED: begin
            read_ok = 1'b1;
            rdata   = 32'(forced_count_r);
          end
          REG_RESTORE: begin
            read_ok  = 1'b1;
            write_ok = 1'b1;
            rdata    = 32'(restore_r);
          end
          REG_SW_WRITTEN: begin
            read_ok = 1'b1;
            rdata   = 32'(written_any);
          end
          REG_WSTAT: begin
            read_ok = 1'b1;
            rdata   = wstat_out_valid ? {1'b1, (31 - WSTAT_W)'(0), wstat_head} : '0;
          end
          REG_WSTAT_LEVEL: begin
            read_ok = 1'b1;
            rdata   = 32'(wstat_level);
          end
          REG_STATS_LO: begin
            read_ok = 1'b1;
            rdata   = stats_out_valid ? stats_head[31:0] : '0;
          end
          REG_STATS_HI: begin
            read_ok = 1'b1;
            rdata   = stats_out_valid ? stats_head[63:32] : '0;
          end
          REG_STATS_LEVEL: begin
            read_ok = 1'b1;
            rdata   = 32'(stats_level);
          end
          default: ;
        endcase
      end
      REGION_PROG: begin
        read_ok  = 1'b1;
        write_ok = 1'b1;
      end
      REGION_WORK: begin
        read_ok = 1'b1;
      end
      REGION_DEC: begin
        write_ok = loading && !checking && (entry_index == dec_count);
      end
      REGION_ENC: begin
        write_ok = loading && !checking && (entry_index == enc_count);
      end
      default: ;
    endcase
  end

  assign error = i_pwrite ? (!write_ok || (i_pstrb != 4'hF)) : !read_ok;

  // Side effects in the first access cycle
  assign zone_write = access && i_pwrite && !error && (region == REGION_PROG);
  assign load_req = access && i_pwrite && !error && (region == REGION_CTRL)
      && (offset == REG_CODE_CTRL) && i_pwdata[0];
  assign commit_req = access && i_pwrite && !error && (region == REGION_CTRL)
      && (offset == REG_CODE_CTRL) && !i_pwdata[0] && i_pwdata[1];
  assign shape_we = access && i_pwrite && !error && (region == REGION_CTRL)
      && (offset == REG_CODE_SHAPE);
  assign dec_we = access && i_pwrite && !error && (region == REGION_DEC);
  assign enc_we = access && i_pwrite && !error && (region == REGION_ENC);
  assign stats_pop = access && !i_pwrite && (region == REGION_CTRL)
      && (offset == REG_STATS_HI) && stats_out_valid;
  assign wstat_pop = access && !i_pwrite && (region == REGION_CTRL)
      && (offset == REG_WSTAT) && wstat_out_valid;

  // Zone reads use the RAM port in the setup cycle unless the broadcast holds it
  assign zone_read = !i_pwrite && ((region == REGION_PROG) || (region == REGION_WORK));
  assign zone_read_early = setup && zone_read && !bcast_read;
  assign zone_read_late = access && zone_read && !early_r;
  assign rsel_work = (region == REGION_WORK) && zone_adaptive;

  // Take no access in reset or in the cycle reset ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_r <= 1'b0;
      early_r  <= 1'b0;
      late_r   <= 1'b0;
      error_r  <= 1'b0;
    end else begin
      access_r <= access;
      early_r  <= zone_read_early;
      late_r   <= zone_read_late;
      if (access) begin
        error_r <= error;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (zone_read_early || zone_read_late) begin
      rsel_work_r   <= rsel_work;
      rsel_parity_r <= zone_row[0];
      rsel_word_r   <= zone_word;
    end
    if (access) begin
      rdata_r <= (early_r && !i_pwrite) ? zone_rdata : rdata;
    end
  end

  // Pick the addressed word from the zone RAM outputs
  always_comb begin
    zone_rdata = prog_rdata[rsel_parity_r][rsel_word_r];
    if (rsel_work_r) begin
      zone_rdata = work_rdata[rsel_parity_r][rsel_word_r*APB_DATA_W+:APB_DATA_W];
    end
  end

  assign o_pready  = access_r;
  assign o_pslverr = access_r && error_r;
  assign o_prdata  = late_r ? zone_rdata : rdata_r;

  // Control registers
  always_comb begin
    errors_set = '0;
    errors_set[ERR_GATE_OVERLAP] = i_gate_overlap;
    errors_set[ERR_GATE_CLOSE] = i_gate_close;
    errors_set[ERR_GATE_REFUSED] = i_gate_refused;
    errors_set[ERR_CODE_LOAD_REFUSED] = loader_refused;
    errors_set[ERR_OVERRUN] = i_overrun;
    errors_set[ERR_STATS_OVERFLOW] = i_stat_valid && !stats_in_ready;
    errors_set[ERR_WSTAT_OVERFLOW] = i_wstat_valid && !wstat_in_ready;
    errors_set[ERR_WGATE_DROPPED] = i_wgate_drop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
      errors_r <= '0;
      irq_enable_r <= '0;
      restore_r <= '0;
    end else begin
      if (access && i_pwrite && !error && (region == REGION_CTRL)) begin
        case (offset)
          REG_SCRATCH: scratch_r <= i_pwdata;
          REG_IRQ_ENABLE: irq_enable_r <= i_pwdata[9:0] & IRQ_MASK[9:0];
          REG_RESTORE: restore_r <= i_pwdata[SETS-1:0];
          default: ;
        endcase
      end

      // New errors win over a clear in the same cycle
      if (access && i_pwrite && !error && (region == REGION_CTRL) && (offset == REG_ERRORS)) begin
        errors_r <= (errors_r & ~i_pwdata[ERRORS-1:0]) | errors_set;
      end else begin
        errors_r <= errors_r | errors_set;
      end
    end
  end

  // Count overruns and forced ends, saturating
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      overrun_count_r <= '0;
      overrun_tag_r   <= '0;
      forced_count_r  <= '0;
    end else begin
      if (i_overrun) begin
        overrun_tag_r <= i_overrun_tag;
        if (overrun_count_r != '1) begin
          overrun_count_r <= overrun_count_r + 1'b1;
        end
      end
      if (i_forced && (forced_count_r != '1)) begin
        forced_count_r <= forced_count_r + 1'b1;
      end
    end
  end

  // Raise the interrupt from enabled causes
  always_comb begin
    irq_cause = '0;
    irq_cause[ERRORS-1:0] = errors_r;
    irq_cause[IRQ_STATS_READY] = stats_out_valid;
    irq_cause[IRQ_WSTAT_READY] = wstat_out_valid;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= (irq_cause & irq_enable_r) != '0;
    end
  end

  assign o_irq = irq_r;

  // Mark every adaptive row as written at reset, so that the first gate on a set
  // loads its programmed copy
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < SETS; s++) begin
      for (int r = 0; r < ZROWS; r++) begin
        if (!ZROW_ADAPTIVE[r]) begin
          written_r[s][r] <= 1'b0;
        end else if (!i_rst_n) begin
          written_r[s][r] <= 1'b1;
        end else if (zone_write && (int'(zone_set) == s) && (int'(zone_row) == r)) begin
          written_r[s][r] <= 1'b1;
        end else if (bcast_read && (int'(bcast_set) == s) && (r / 2 == int'(bcast_pair))) begin
          written_r[s][r] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < SETS; s++) begin
      written_any[s] = written_r[s] != '0;
    end
  end

  // Read pair p in cycle t+1+2p, so that row k leaves in cycle t+2+k
  assign bcast_read = i_bcast_start || (out_active_r && out_row_r[0] && (out_row_r != '1));
  assign bcast_set  = i_bcast_start ? i_bcast_set : bcast_set_r;
  assign bcast_pair = i_bcast_start ? 4'd0 : out_row_r[4:1] + 1'b1;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      use_prog[p] = !ZROW_ADAPTIVE[{bcast_pair, 1'(p)}] || restore_r[bcast_set]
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
    end else if (zone_read_early || zone_read_late) begin
      prog_re = 1'b1;
      work_re = pair_adaptive(zone_row[4:1]);
    end
  end

  // Write the programmed copy one word at a time
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      for (int w = 0; w < WORDS; w++) begin
        prog_we[p][w] = zone_write && (zone_row[0] == 1'(p)) && (zone_word == 2'(w));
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
          .i_we   (prog_we[p][w]),
          .i_waddr(zone_prog_addr),
          .i_wdata(i_pwdata),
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
        .i_we   (work_we[p]),
        .i_waddr(work_waddr[p]),
        .i_wdata(work_wdata[p]),
        .i_re   (work_re),
        .i_raddr(work_raddr),
        .o_rdata(work_rdata[p])
    );
  end

  // Code loader
  mk_code_loader u_loader (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_load        (load_req),
      .i_commit      (commit_req),
      .i_busy        (i_busy),
      .o_load_refused(loader_refused),
      .i_shape_we    (shape_we),
      .i_shape_mb    (i_pwdata[LAYER_W-1:0]),
      .i_shape_nb    (i_pwdata[8+:COL_W]),
      .i_dec_we      (dec_we),
      .i_enc_we      (enc_we),
      .i_entry       (i_pwdata[ENTRY_W-1:0]),
      .o_loading     (loading),
      .o_checking    (checking),
      .o_started     (started),
      .o_dec_count   (dec_count),
      .o_enc_count   (enc_count),
      .o_valid       (o_code_valid),
      .o_error       (code_error),
      .o_mb          (o_code_mb),
      .o_nb          (o_code_nb),
      .o_k           (o_code_k),
      .o_x           (o_code_x),
      .o_m           (o_code_m),
      .o_dec_we      (o_dec_we),
      .o_dec_addr    (o_dec_addr),
      .o_dec_entry   (o_dec_entry),
      .o_enc_we      (o_enc_we),
      .o_enc_addr    (o_enc_addr),
      .o_enc_entry   (o_enc_entry)
  );

  // Statistics FIFO
  mk_fifo #(
      .WIDTH(STAT_W),
      .DEPTH(STATS_DEPTH)
  ) u_stats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_stat_valid),
      .o_ready(stats_in_ready),
      .i_data (i_stat),
      .o_valid(stats_out_valid),
      .i_ready(stats_pop),
      .o_data (stats_head),
      .o_level(stats_level)
  );

  // Write status FIFO
  mk_fifo #(
      .WIDTH(WSTAT_W),
      .DEPTH(WSTAT_DEPTH)
  ) u_wstat (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wstat_valid),
      .o_ready(wstat_in_ready),
      .i_data (i_wstat),
      .o_valid(wstat_out_valid),
      .i_ready(wstat_pop),
      .o_data (wstat_head),
      .o_level(wstat_level)
  );

`ifndef SYNTHESIS
  // Exactly one wait state
  a_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_psel && i_penable && !access_r |-> !o_pready ##1 o_pready);

  // The broadcast never restarts while it runs, because accepted edges are 64 cycles apart
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bcast_start |-> !out_active_r);

  // A late zone read always finds the RAM port free
  a_late_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zone_read_late |-> !bcast_read);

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
