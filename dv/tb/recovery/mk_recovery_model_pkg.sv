// Recovery unit reference model

package mk_recovery_model_pkg;

  import mk_pkg::*;

  // Inputs of one cycle
  typedef struct {
    bit rst_n;
    bit reg_valid;
    bit reg_write;
    int reg_addr;
    int unsigned reg_wdata;
    bit code_valid;
    bit hand_valid;
    int hand_buffer;
    int hand_tag;
    int hand_status;
    bit rjob_done[4];
    int rjob_buffer[4];
    int rjob_status[4];
    int rjob_iterations[4];
    int rjob_globals[4];
    bit result_taken;
    logic [255:0] area_rd_data;
  } rstim_t;

  // Registered outputs after one cycle
  typedef struct {
    bit reg_ready;
    int unsigned reg_rdata;
    bit reg_error;
    bit release_valid;
    int release_buffer;
    bit area_rd_valid;
    int area_rd_buffer;
    int area_rd_word;
    bit area_wr_valid;
    int area_wr_buffer;
    int area_wr_word;
    logic [255:0] area_wr_data;
    bit rjob_request;
    int rjob_buffer;
  } rexp_t;

  typedef struct {
    int state;
    int buffer;
    int tag;
    int first;
    int last;
    int last_iterations;
    int last_globals;
    bit has_result;
    int error;
    bit mask_fir, mask_target, mask_erase, mask_limits;
    int iter_limit, global_limit, erase_mode, erase_start, erase_length, g1, g2;
    int taps[32];
  } rslot_t;

  // One planned area or job action of the running sequence
  typedef struct {
    int at;
    int kind;
    int word;
  } action_t;

  typedef struct {
    int commands;
    int refused[5];
    int redecodes;
    int releases;
    int results;
    int taken;
    int behind_offer;
    int reg_errors;
    int queued_sequences;
    int mask_seen[16];
  } rhits_t;

  class recovery_model #(
      int RECOVERY_SLOTS = 2,
      int ENGINES = 2
  );
    localparam int A_READ = 0, A_MERGE = 1, A_FIR = 2, A_REQUEST = 3;
    localparam int S_EMPTY = 0, S_HELD = 1, S_SETUP = 2, S_JOB = 3, S_RESULT = 4;

    rslot_t slot[RECOVERY_SLOTS];
    action_t plan[$];
    bit seq_busy;
    int seq_slot;
    int offered;
    int now;
    rexp_t exp;
    rhits_t hits;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (slot[s]) begin
        slot[s].state = S_EMPTY;
        slot[s].has_result = 0;
        slot[s].error = 0;
        slot[s].iter_limit = 0;
        slot[s].global_limit = 0;
        slot[s].erase_mode = 0;
        slot[s].erase_start = 0;
        slot[s].erase_length = 0;
        slot[s].g1 = 0;
        slot[s].g2 = 0;
        foreach (slot[s].taps[k]) slot[s].taps[k] = 0;
      end
      plan.delete();
      seq_busy = 0;
      offered = -1;
      now = 0;
      exp.reg_ready = 0;
      exp.reg_error = 0;
      exp.release_valid = 0;
      exp.area_rd_valid = 0;
      exp.area_wr_valid = 0;
      exp.rjob_request = 0;
    endfunction

    // Slot whose result is offered, -1 for none. An offer stays on its slot until it is taken,
    // and a new offer goes to the lowest slot in RESULT.
    function int offer();
      if (offered >= 0) return offered;
      foreach (slot[s]) if (slot[s].state == S_RESULT) return s;
      return -1;
    endfunction

    // Register read value of one slot, -1 for a bus error
    function longint read_value(int s, int offset);
      rslot_t x = slot[s];
      if (offset >= 'h40 && offset < 'h40 + 4 * 32 && offset % 4 == 0)
        return x.taps[(offset-'h40)/4];
      case (offset)
        'h00: return x.state == S_EMPTY ? 0 : (longint'(x.tag) << 16) | x.state;
        'h04:
        return x.state == S_EMPTY ? 0 : (longint'(x.has_result) << 19) | (x.last_globals << 16) | (x.last_iterations << 8)
            | (x.last << 4) | x.first;
        'h0C: return x.error;
        'h10: return (x.global_limit << 8) | x.iter_limit;
        'h14: return x.erase_mode;
        'h18: return (longint'(x.erase_length) << 16) | x.erase_start;
        'h1C: return (x.g2 << 8) | x.g1;
        default: return -1;
      endcase
    endfunction

    function bit writable(int offset);
      if (offset >= 'h40 && offset < 'h40 + 4 * 32 && offset % 4 == 0) return 1;
      return offset inside {'h08, 'h10, 'h14, 'h18, 'h1C};
    endfunction

    // Plan a sequence that starts in the current cycle
    function void start_sequence(int s);
      int t = now + 1;
      seq_busy = 1;
      seq_slot = s;
      if (slot[s].mask_target || slot[s].mask_erase || slot[s].mask_limits) begin
        plan.push_back('{now + 1, A_READ, 0});
        plan.push_back('{now + 4, A_MERGE, 0});
        t = now + 5;
      end
      if (slot[s].mask_fir) begin
        plan.push_back('{t, A_FIR, 1});
        plan.push_back('{t + 1, A_FIR, 2});
        t = t + 2;
      end
      plan.push_back('{t, A_REQUEST, 0});
    endfunction

    // Word 0 with the selected settings put in
    function logic [255:0] merge(int s, logic [255:0] word);
      rslot_t x = slot[s];
      if (x.mask_limits) begin
        word[23:16] = 8'(x.iter_limit);
        word[26:24] = 3'(x.global_limit);
      end
      if (x.mask_erase) begin
        word[49:48] = 2'(x.erase_mode);
        word[79:64] = 16'(x.erase_start);
        word[95:80] = 16'(x.erase_length);
      end
      if (x.mask_target) begin
        word[103:96]  = 8'(x.g1);
        word[111:104] = 8'(x.g2);
      end
      return word;
    endfunction

    function logic [255:0] tap_word(int s, int word);
      logic [767:0] flat = '0;
      for (int k = 0; k < 32; k++) flat[12*k+:12] = 12'(slot[s].taps[k]);
      return word == 1 ? flat[255:0] : flat[511:256];
    endfunction

    // Advance one clock edge with the inputs of the cycle
    function void step(rstim_t in);
      rexp_t  nx;
      rslot_t prior[RECOVERY_SLOTS];
      int acc_slot, offset;
      bit acc_ok;
      int hand_slot = -1;
      int result_slot;

      if (!in.rst_n) begin
        reset();
        return;
      end
      prior = slot;
      result_slot = offer();
      nx = exp;
      nx.release_valid = 0;
      nx.area_rd_valid = 0;
      nx.area_wr_valid = 0;
      nx.rjob_request = 0;

      // Actions of the running sequence due in the next cycle
      foreach (plan[k]) begin
        if (plan[k].at == now + 1) begin
          int s = seq_slot;
          case (plan[k].kind)
            A_READ: begin
              nx.area_rd_valid  = 1;
              nx.area_rd_buffer = slot[s].buffer;
              nx.area_rd_word   = 0;
            end
            A_MERGE: begin
              nx.area_wr_valid  = 1;
              nx.area_wr_buffer = slot[s].buffer;
              nx.area_wr_word   = 0;
              nx.area_wr_data   = merge(s, in.area_rd_data);
            end
            A_FIR: begin
              nx.area_wr_valid  = 1;
              nx.area_wr_buffer = slot[s].buffer;
              nx.area_wr_word   = plan[k].word;
              nx.area_wr_data   = tap_word(s, plan[k].word);
            end
            default: begin
              nx.rjob_request = 1;
              nx.rjob_buffer  = slot[s].buffer;
            end
          endcase
        end
      end

      // Register access
      acc_slot = (in.reg_addr >> 8) & 'hf;
      offset = in.reg_addr & 'hff;
      acc_ok = acc_slot < RECOVERY_SLOTS &&
          (in.reg_write ? writable(offset) : read_value(acc_slot, offset) >= 0);
      nx.reg_ready = in.reg_valid;
      nx.reg_error = in.reg_valid && !acc_ok;
      nx.reg_rdata = (in.reg_valid && !in.reg_write && acc_ok) ?
          int'(read_value(acc_slot, offset)) : 0;
      if (in.reg_valid && !acc_ok) hits.reg_errors++;

      // Handover to the lowest empty slot
      for (int s = RECOVERY_SLOTS - 1; s >= 0; s--) if (prior[s].state == S_EMPTY) hand_slot = s;

      if (in.reg_valid && in.reg_write && acc_ok) begin
        rslot_t x = slot[acc_slot];
        int unsigned d = in.reg_wdata;
        if (offset == 'h08) begin
          int op = d & 3;
          int code;
          if (x.state == S_EMPTY) code = 1;
          else if (x.state != S_HELD) code = 2;
          else if (op == 1 && !in.code_valid) code = 3;
          else if (op != 1 && op != 2) code = 4;
          else code = 0;
          hits.commands++;
          hits.refused[code]++;
          x.error = code;
          if (code == 0 && op == 1) begin
            x.mask_fir = d[8];
            x.mask_target = d[9];
            x.mask_erase = d[10];
            x.mask_limits = d[11];
            x.state = S_SETUP;
            hits.redecodes++;
            if (seq_busy) hits.queued_sequences++;
            hits.mask_seen[(d>>8)&15]++;
          end
          if (code == 0 && op == 2) begin
            x.state = S_EMPTY;
            nx.release_valid = 1;
            nx.release_buffer = x.buffer;
            hits.releases++;
          end
        end else if (offset == 'h10) begin
          x.iter_limit   = d & 'hff;
          x.global_limit = (d >> 8) & 7;
        end else if (offset == 'h14) begin
          x.erase_mode = d & 3;
        end else if (offset == 'h18) begin
          x.erase_start  = d & 'hffff;
          x.erase_length = d >> 16;
        end else if (offset == 'h1C) begin
          x.g1 = d & 'hff;
          x.g2 = (d >> 8) & 'hff;
        end else begin
          x.taps[(offset-'h40)/4] = d & 'hfff;
        end
        slot[acc_slot] = x;
      end

      if (in.hand_valid && hand_slot >= 0) begin
        slot[hand_slot].state = S_HELD;
        slot[hand_slot].buffer = in.hand_buffer;
        slot[hand_slot].tag = in.hand_tag;
        slot[hand_slot].first = in.hand_status;
        slot[hand_slot].last = 0;
        slot[hand_slot].last_iterations = 0;
        slot[hand_slot].last_globals = 0;
        slot[hand_slot].has_result = 0;
      end

      // Job results
      for (int e = 0; e < ENGINES; e++) begin
        for (int s = 0; s < RECOVERY_SLOTS; s++) begin
          if (in.rjob_done[e] && prior[s].state == S_JOB && prior[s].buffer == in.rjob_buffer[e])
          begin
            slot[s].state = S_RESULT;
            slot[s].last = in.rjob_status[e];
            slot[s].last_iterations = in.rjob_iterations[e];
            slot[s].last_globals = in.rjob_globals[e];
            slot[s].has_result = 1;
            hits.results++;
            if (result_slot > s) hits.behind_offer++;
          end
        end
      end
      if (in.result_taken && result_slot >= 0) begin
        slot[result_slot].state = S_HELD;
        hits.taken++;
      end
      offered = in.result_taken ? -1 : result_slot;

      // The request of the running sequence moves its slot to JOB and frees the sequencer
      foreach (plan[k]) begin
        if (plan[k].at == now + 1 && plan[k].kind == A_REQUEST) begin
          slot[seq_slot].state = S_JOB;
          seq_busy = 0;
        end
      end
      plan = plan.find(a) with (a.at > now + 1);

      now++;

      // Start the lowest waiting slot once the sequencer is free
      if (!seq_busy) begin
        for (int s = 0; s < RECOVERY_SLOTS; s++) begin
          if (before_setup(s)) begin
            if (plan.size() == 0) start_sequence(s);
            break;
          end
        end
      end
      exp = nx;
    endfunction

    // A slot in SETUP as registered at the start of the new cycle
    function bit before_setup(int s);
      return slot[s].state == S_SETUP;
    endfunction

  endclass

endpackage
