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

    // Zone row broadcast, the copy each adaptive row came from, and the adaptation enables
    output zrow_t o_zrow,
    output logic  o_zrow_work,
    output logic  o_adapt_eq,
    output logic  o_adapt_det,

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

    // Credit pool cap and read-back
    output logic [ CREDIT_CAP_W-1:0] o_credit_cap,
    input  logic [CREDIT_POOL_W-1:0] i_credit,

    // Recovery region, answered in the cycle after the access
    output logic                  o_rec_valid,
    output logic                  o_rec_write,
    output logic [          11:0] o_rec_addr,
    output logic [APB_DATA_W-1:0] o_rec_wdata,
    input  logic [APB_DATA_W-1:0] i_rec_rdata,
    input  logic                  i_rec_error,

    // Sector statistics and write status
    input logic          i_stat_valid,
    input status_beat_t  i_stat,
    input logic          i_wstat_valid,
    input write_status_t i_wstat,
    input logic          i_wgate_drop,

    // Erased-bit counts of synced sectors
    input logic        i_erase_valid,
    input erase_stat_t i_erase,

    // Servo counters
    input logic [15:0] i_servo_drop,
    input logic [15:0] i_servo_miss,
    input logic [15:0] i_servo_trunc,

    output logic o_irq
);

  localparam int STATS_LEVEL_W = $clog2(STATS_DEPTH + 1);
  localparam int WSTAT_LEVEL_W = $clog2(WSTAT_DEPTH + 1);
  localparam int WSTAT_W = $bits(write_status_t);
  localparam int STAT_W = $bits(status_beat_t);
  localparam int COUNT_FIELD_W = 16;

  localparam logic [31:0] CONFIG_VALUE = {
    4'd0, 4'($clog2(Z)), 4'd0, 4'(RECOVERY_SLOTS), 3'd0, 5'(SLOTS), 4'(ENGINES), 4'(READERS)
  };
  localparam logic [31:0] IRQ_MASK = 32'h0000_0FFF;

  typedef enum logic [2:0] {
    REGION_NONE,
    REGION_CTRL,
    REGION_PROG,
    REGION_WORK,
    REGION_DEC,
    REGION_ENC,
    REGION_REC
  } region_e;

  // APB access state
  logic                        run_r;
  logic                        setup;
  logic                        access;
  logic                        access_r;
  logic                        early_r;
  logic                        late_r;
  logic                        error_r;
  logic                        rec_r;
  logic    [   APB_DATA_W-1:0] rdata_r;
  logic    [   APB_DATA_W-1:0] rdata;
  logic                        error;
  region_e                     region;
  logic    [              7:0] offset;
  logic    [        SET_W-1:0] zone_set;
  logic    [   ZROW_IDX_W-1:0] zone_row;
  logic    [              1:0] zone_word;
  logic                        zone_adaptive;
  logic    [              9:0] entry_index;
  logic                        write_ok;
  logic                        read_ok;
  logic                        zone_read;
  logic                        zone_read_early;
  logic                        zone_read_late;
  logic                        zone_write;

  // Read data select for zone reads
  logic                        rsel_work;
  logic    [   APB_DATA_W-1:0] zone_rdata;

  // Control registers
  logic    [   APB_DATA_W-1:0] scratch_r;
  logic    [       ERRORS-1:0] errors_r;
  logic    [       ERRORS-1:0] errors_set;
  logic    [         IRQS-1:0] irq_enable_r;
  logic    [         IRQS-1:0] irq_cause;
  logic                        irq_r;
  logic    [         SETS-1:0] restore_r;
  logic    [COUNT_FIELD_W-1:0] overrun_count_r;
  logic    [        TAG_W-1:0] overrun_tag_r;
  logic    [COUNT_FIELD_W-1:0] forced_count_r;
  logic    [ CREDIT_CAP_W-1:0] credit_cap_r;
  logic    [         SETS-1:0] written_any;

  // Loader requests
  logic                        load_req;
  logic                        commit_req;
  logic                        shape_we;
  logic                        dec_we;
  logic                        enc_we;
  logic                        loader_refused;
  logic                        loading;
  logic                        checking;
  logic                        started;
  logic    [        NNZ_W-1:0] dec_count;
  logic    [        NNZ_W-1:0] enc_count;
  logic    [      CHECK_W-1:0] code_error;

  // FIFOs
  logic                        stats_in_ready;
  logic                        stats_out_valid;
  logic                        stats_pop;
  logic    [       STAT_W-1:0] stats_head;
  logic    [STATS_LEVEL_W-1:0] stats_level;
  logic                        wstat_in_ready;
  logic                        wstat_out_valid;
  logic                        wstat_pop;
  logic    [      WSTAT_W-1:0] wstat_head;

  logic    [WSTAT_LEVEL_W-1:0] wstat_level;
  logic                        erase_hit;
  logic    [   APB_DATA_W-1:0] erase_rdata;
  logic                        erase_overflow;
  logic                        erase_ready;

  // Zone storage
  logic                        bcast_read;
  logic                        adapt_eq_r;
  logic                        adapt_det_r;

  // Decode the APB address. An access phase that meets the first reset cycle is dropped,
  // because its zone RAM write would land while every register write is lost.
  assign setup = run_r && i_psel && !i_penable;
  assign access = run_r && i_rst_n && i_psel && i_penable && !access_r;
  assign offset = i_paddr[7:0];
  assign zone_set = i_paddr[12:9];
  assign zone_adaptive = ZROW_ADAPTIVE[zone_row];
  assign zone_row = i_paddr[8:4];
  assign zone_word = i_paddr[3:2];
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
    end else if (i_paddr[15:12] == 4'h1) begin
      region = REGION_REC;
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
          REG_VERSION: begin
            read_ok = 1'b1;
            rdata   = VERSION_VALUE;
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
          REG_CREDIT_CAP: begin
            read_ok  = 1'b1;
            write_ok = 1'b1;
            rdata    = 32'(credit_cap_r);
          end
          REG_CREDIT: begin
            read_ok = 1'b1;
            rdata   = 32'(signed'(i_credit));
          end
          REG_RESTORE: begin
            read_ok  = 1'b1;
            write_ok = 1'b1;
            rdata    = 32'(restore_r);
          end
          REG_ADAPT_CTRL: begin
            read_ok  = 1'b1;
            write_ok = 1'b1;
            rdata    = {30'd0, adapt_det_r, adapt_eq_r};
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
          REG_SERVO_DROP: begin
            read_ok = 1'b1;
            rdata   = {16'd0, i_servo_drop};
          end
          REG_SERVO_MISS: begin
            read_ok = 1'b1;
            rdata   = {i_servo_trunc, i_servo_miss};
          end
          default: begin
            read_ok = erase_hit;
            rdata   = erase_rdata;
          end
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
      REGION_REC: begin
        read_ok  = 1'b1;
        write_ok = 1'b1;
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

  // Forward recovery accesses that pass the strobe check
  assign o_rec_valid = access && !error && (region == REGION_REC);
  assign o_rec_write = i_pwrite;
  assign o_rec_addr = i_paddr[11:0];
  assign o_rec_wdata = i_pwdata;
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
      rec_r    <= 1'b0;
    end else begin
      access_r <= access;
      early_r  <= zone_read_early;
      late_r   <= zone_read_late;
      rec_r    <= o_rec_valid;
      if (access) begin
        error_r <= error;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (access) begin
      rdata_r <= (early_r && !i_pwrite) ? zone_rdata : rdata;
    end
  end


  assign o_pready = access_r;
  assign o_pslverr = access_r && (error_r || (rec_r && i_rec_error));
  assign o_credit_cap = credit_cap_r;
  assign o_prdata = late_r ? zone_rdata : rec_r ? i_rec_rdata : rdata_r;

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
    errors_set[ERR_ERASE_OVERFLOW] = erase_overflow;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scratch_r <= '0;
      errors_r <= '0;
      irq_enable_r <= '0;
      restore_r <= '0;
      credit_cap_r <= '0;
      adapt_eq_r <= 1'b0;
      adapt_det_r <= 1'b0;
    end else begin
      if (access && i_pwrite && !error && (region == REGION_CTRL)) begin
        case (offset)
          REG_SCRATCH: scratch_r <= i_pwdata;
          REG_IRQ_ENABLE: irq_enable_r <= i_pwdata[IRQS-1:0] & IRQ_MASK[IRQS-1:0];
          REG_RESTORE: restore_r <= i_pwdata[SETS-1:0];
          REG_CREDIT_CAP: credit_cap_r <= i_pwdata[CREDIT_CAP_W-1:0];
          REG_ADAPT_CTRL: {adapt_det_r, adapt_eq_r} <= i_pwdata[1:0];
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
    irq_cause[IRQ_ERASE_READY] = erase_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_r <= 1'b0;
    end else begin
      irq_r <= (irq_cause & irq_enable_r) != '0;
    end
  end

  assign o_irq = irq_r;

  // Zone sets, broadcast and write-back
  mk_regs_zone u_zone (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bcast_start(i_bcast_start),
      .i_bcast_set  (i_bcast_set),
      .i_restore    (restore_r),
      .i_zone_write (zone_write),
      .i_zone_read  (zone_read_early || zone_read_late),
      .i_zone_work  (rsel_work),
      .i_zone_set   (zone_set),
      .i_zone_row   (zone_row),
      .i_zone_word  (zone_word),
      .i_wdata      (i_pwdata),
      .o_zone_rdata (zone_rdata),
      .o_bcast_read (bcast_read),
      .o_written_any(written_any),
      .o_zrow       (o_zrow),
      .o_zrow_work  (o_zrow_work),
      .i_wb_valid   (i_wb_valid),
      .o_wb_ready   (o_wb_ready),
      .i_wb_set     (i_wb_set),
      .i_wb_row     (i_wb_row),
      .i_wb_data    (i_wb_data)
  );

  assign o_adapt_eq  = adapt_eq_r;
  assign o_adapt_det = adapt_det_r;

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

  // Erasure statistics FIFO
  mk_regs_erase u_erase (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (i_erase_valid),
      .i_stat    (i_erase),
      .i_read    (access && !i_pwrite && (region == REGION_CTRL)),
      .i_offset  (offset),
      .o_hit     (erase_hit),
      .o_rdata   (erase_rdata),
      .o_overflow(erase_overflow),
      .o_ready   (erase_ready)
  );

`ifndef SYNTHESIS
  // Exactly one wait state, and one more for an access phase in the cycle reset rises
  a_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r && i_psel && i_penable && !access_r |-> !o_pready ##1 o_pready);
  a_reset_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !run_r && i_psel && i_penable |-> !o_pready ##1 !o_pready ##1 o_pready);

  // A late zone read always finds the RAM port free
  a_late_port_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) zone_read_late |-> !bcast_read);

`endif

endmodule
