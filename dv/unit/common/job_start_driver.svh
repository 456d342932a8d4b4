  // Job starts are driven by this one process, on the falling edge, from the slots the bench
  // queues in start_q. A start written from the bench's tasks can fall in the time step of the
  // clear of the one before, and Verilator applies such writes in code order rather than in the
  // order they ran, which drops the start. The include goes after the bench's processes, so
  // that they keep the random seeds they are given in order.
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
