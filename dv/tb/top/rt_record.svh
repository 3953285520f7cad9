// Next record on the read stream

// Wait up to limit cycles for the next beat with TUSER or TLAST from beat first of the read
// stream log on, and require both flags on it
task automatic find_record(input string name, input int first, input int limit,
                           output int end_index);
  int waited;
  waited = 0;
  end_index = -1;
  forever begin
    for (int i = first; i < h.rs_log.size(); i++) begin
      if (h.rs_log[i].user || h.rs_log[i].last) begin
        end_index = i;
        break;
      end
    end
    if (end_index >= 0) break;
    @(negedge h.clk);
    waited++;
    if (waited > limit) begin
      h.fail($sformatf(
             "record %s did not arrive in %0d cycles, %0d beats pending",
             name,
             limit,
             h.rs_log.size() - first
             ));
    end
  end
  if (!(h.rs_log[end_index].user && h.rs_log[end_index].last)) begin
    h.fail($sformatf(
           "record %s status beat has TUSER %0b TLAST %0b",
           name,
           h.rs_log[end_index].user,
           h.rs_log[end_index].last
           ));
  end
endtask
