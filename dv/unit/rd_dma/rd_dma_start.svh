  `include "job_start_driver.svh"

  // A job that holds its slot for a whole scenario's time ends the run, because the waits of
  // the scenarios have no limit of their own and a lost segment would otherwise hang them.
  always @(posedge clk) begin
    for (int s = 0; s < Slots; s++) begin
      if (in_slot[s] != null && cycle - in_slot[s].start_cycle > ScenarioTimeout)
        $fatal(1, "job %0d held slot %0d for %0d cycles", in_slot[s].id, s, ScenarioTimeout);
    end
  end
