module lup_llr_queue_formal
  import lup_pkg::*;
#(
  parameter int unsigned Entries = 4
);

  function automatic cfg_t formal_cfg();
    cfg_t cfg;
    cfg = CfgFr1;
    cfg.llr_queue_entries = 8'(Entries);
    return cfg;
  endfunction

  // the queue's ports are left open, so the proof drives every input freely
  lup_llr_queue #(.Cfg(formal_cfg())) u_queue ();

endmodule
