module tb_accuracy;

  import lup_dv_pkg::*;
  import lup_tb_pkg::*;
  import lup_model_pkg::*;
  import lup_sb_pkg::*;

  // one seeded slot through the plant and the reference model, dumped for the Python detector
  initial begin
    lup_axi_mem_cfg cfg;
    lup_scoreboard sb;
    automatic lup_job_desc desc = new();
    lup_plant plant;
    lup_sb_job job;
    int set;
    int los;
    int stride;
    int mode;
    string prefix;

    if (!$value$plusargs("set=%d", set)) set = 0;
    if (!$value$plusargs("los=%d", los)) los = 0;
    if (!$value$plusargs("stride=%d", stride)) stride = 5;
    if (!$value$plusargs("mode=%d", mode)) mode = 0;
    if (!$value$plusargs("dump=%s", prefix)) $fatal(1, "accuracy: +dump=DIR/ is required");

    cfg = new(64'(set));
    sb = new(cfg, 1'b0);
    sb.dump_prefix = prefix;
    plant = new(64'(1000 * los) + 64'(set) + 64'd1);
    plant.los = los[0];
    plant.snr_db = 30.0;
    plant.est_snr_db = 30.0;
    plant.dump_prefix = prefix;

    desc.users = 8;
    desc.symbols = 4;
    desc.stride = stride;
    desc.mode = mode;
    desc.nsc = 192;
    desc.h_base = 64'h0000_1000_0000;
    desc.y_base = 64'h0000_2000_0000;
    desc.y_pitch = 64'h0000_0001_0000;
    for (int u = 0; u < 8; u++) begin
      desc.qm[u] = 8;
      desc.llr_base[u] = 64'h0000_4000_0000 + 64'(u) * 64'h0010_0000;
    end
    plant.build(desc, cfg.mem);
    job = sb.expect_job(desc, 0);
    $display(
        "accuracy: set %0d los %0d stride %0d mode %0d, plant saturations %0d, model saturations %0d",
        set, los, stride, mode, plant.saturations, job.result.saturations);
    if (cfg.report.errors == 0 && job.result.llr[0].size() == desc.symbols * desc.nsc * 8) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
