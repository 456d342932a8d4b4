  // Job starts are driven by this one process, on the falling edge. It is included after the
  // scenarios, so that the processes above keep the random seeds they are given in order.
  always @(negedge clk) begin
    job_start_t next;
    next = '0;
    if (start_q.size() > 1) fail("two job starts asked for in one cycle");
    if (start_q.size() != 0) begin
      next.valid = 1'b1;
      next.slot  = start_q.pop_front();
    end
    job_start <= next;
  end
