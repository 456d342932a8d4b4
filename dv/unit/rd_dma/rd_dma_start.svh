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

  // A job that holds its slot for a whole scenario's time ends the run, because the waits of
  // the scenarios have no limit of their own and a lost segment would otherwise hang them.
  always @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (in_slot[s] != null && cycle - in_slot[s].start_cycle > ScenarioTimeout)
        $fatal(1, "job %0d held slot %0d for %0d cycles", in_slot[s].id, s, ScenarioTimeout);
    end
  end
