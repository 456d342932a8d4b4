package lup_sb_pkg;

  import lup_dv_pkg::*;
  import lup_tb_pkg::*;
  import lup_model_pkg::*;

  localparam longint unsigned CplBytes = 32;
  localparam int unsigned RingEntries = 64;
  localparam int unsigned MaxMismatches = 10;

  // completion entry fields
  localparam longint unsigned CplCookie = 'h00;
  localparam longint unsigned CplStatus = 'h08;
  localparam longint unsigned CplDetail = 'h09;
  localparam longint unsigned CplIndex = 'h0a;
  localparam longint unsigned CplReserved0 = 'h0b;
  localparam longint unsigned CplSaturations = 'h0c;
  localparam longint unsigned CplFloors = 'h10;
  localparam longint unsigned CplGated = 'h14;
  localparam longint unsigned CplSequence = 'h18;
  localparam longint unsigned CplReserved1 = 'h1c;

  // completion status codes
  localparam int unsigned JobOk = 'h00;
  localparam int unsigned JobDescError = 'h01;
  localparam int unsigned JobReadError = 'h02;
  localparam int unsigned JobWriteError = 'h03;
  localparam int unsigned JobAborted = 'h04;
  localparam int unsigned JobTimeout = 'h05;

  // one submitted job and what it must produce
  class lup_sb_job;
    int              number;
    lup_job_desc     desc;
    int              ring_index;
    int              status;
    int              detail;
    bit              check_llrs;
    bit              check_stats;
    lup_ref_result   result;
    byte unsigned    tx_bits     [MaxUsers] [$];
    bit              have_bits;
    bit              entry_lost;
    longint unsigned free_lo     [       $];
    longint unsigned free_hi     [       $];
    int              other_status[       $];
    int              entry_sequence;
    longint unsigned entry_saturations;
    longint unsigned entry_floors;
    longint unsigned entry_gated;

    // bytes whose value the specification leaves free
    function void free_bytes(longint unsigned lo, longint unsigned len);
      free_lo.push_back(lo);
      free_hi.push_back(lo + len);
    endfunction

    function bit is_free(longint unsigned addr);
      foreach (free_lo[i]) if (addr >= free_lo[i] && addr < free_hi[i]) return 1'b1;
      return 1'b0;
    endfunction

    // another status that an event in flight can give the job, such as an abort
    function void allow_status(int value);
      if (value == status) return;
      foreach (other_status[i]) if (other_status[i] == value) return;
      other_status.push_back(value);
    endfunction

    function bit allows(int value);
      if (value == status) return 1'b1;
      foreach (other_status[i]) if (other_status[i] == value) return 1'b1;
      return 1'b0;
    endfunction

    function bit killed();
      return status == JobReadError || status == JobAborted || status == JobTimeout;
    endfunction
  endclass

  class lup_scoreboard;
    lup_ref_model    model;
    lup_axi_mem_cfg  mem_cfg;
    lup_report       report;
    lup_sb_job       pending            [$];
    int              jobs_submitted;
    int              jobs_checked;
    int              ok_jobs;
    longint unsigned llr_bytes_checked;
    int unsigned     next_sequence;
    longint unsigned cq_base;
    int              cq_first;
    real             max_bit_error_rate;
    string           dump_prefix;

    function new(lup_axi_mem_cfg cfg, bit fr1_build);
      mem_cfg = cfg;
      report = cfg.report;
      model = new(fr1_build);
      jobs_submitted = 0;
      jobs_checked = 0;
      ok_jobs = 0;
      llr_bytes_checked = 0;
      next_sequence = 0;
      cq_base = 0;
      cq_first = 0;
      max_bit_error_rate = 1.0e-3;
      dump_prefix = "";
    endfunction

    // the model's estimates and LLRs for the Python checks
    protected function void dump_result(lup_sb_job job);
      int fd_z;
      int fd_llr;
      lup_job_desc desc = job.desc;
      fd_z   = $fopen($sformatf("%sz_model_%0d.txt", dump_prefix, job.number), "w");
      fd_llr = $fopen($sformatf("%sllr_model_%0d.txt", dump_prefix, job.number), "w");
      if (fd_z == 0 || fd_llr == 0) begin
        report.error($sformatf("cannot write model results under %s", dump_prefix));
        return;
      end
      for (int u = 0; u < desc.users; u++) begin
        for (int n = 0; n < desc.symbols * desc.nsc; n++) begin
          $fwrite(fd_z, "%0d %0d %0d %.9e %.9e\n", u, n / desc.nsc, n % desc.nsc,
                  job.result.z_re[u][n], job.result.z_im[u][n]);
          $fwrite(fd_llr, "%0d %0d %0d", u, n / desc.nsc, n % desc.nsc);
          for (int q = 0; q < desc.qm[u]; q++)
          $fwrite(fd_llr, " %0d", job.result.llr[u][n*desc.qm[u]+q]);
          $fwrite(fd_llr, "\n");
        end
      end
      $fclose(fd_z);
      $fclose(fd_llr);
    endfunction

    // called when the descriptor is in memory and before its doorbell; the model reads the
    // inputs now, while they are known to be intact
    // full_check runs the model for a job that is not OK but still writes every LLR
    function lup_sb_job expect_job(lup_job_desc desc, int ring_index, int status = JobOk,
                                   int detail = 0, bit full_check = 1'b0);
      lup_sb_job job = new();
      int cq_index;
      job.number = jobs_submitted++;
      job.desc = desc;
      job.ring_index = ring_index;
      job.status = status;
      job.detail = detail;
      job.check_llrs = status == JobOk || full_check;
      job.check_stats = (status == JobOk || status == JobDescError || full_check) && !job.killed();
      job.have_bits = 1'b0;
      job.entry_lost = 1'b0;
      job.entry_sequence = -1;
      if (job.check_llrs) begin
        ok_jobs++;
        job.result = model.run_job(desc, mem_cfg.mem);
        if (dump_prefix != "") dump_result(job);
        for (int u = 0; u < desc.users; u++) begin
          void'(mem_cfg.shadow.add(
              job.number, $sformatf("llr%0d", u), desc.llr_base[u], desc.llr_bytes(u)
          ));
          if (job.result.llr[u].size() != int'(desc.llr_bytes(u)))
            report.error($sformatf(
                         "model returned %0d LLRs for user %0d, expected %0d",
                         job.result.llr[u].size(),
                         u,
                         desc.llr_bytes(
                             u
                         )
                         ));
        end
      end else if (status != JobDescError) begin
        // a killed job may leave any part of its buffers written, but nothing else
        for (int u = 0; u < desc.users; u++)
        void'(mem_cfg.shadow.add(
            job.number, $sformatf("llr%0d", u), desc.llr_base[u], desc.llr_bytes(u)
        ));
      end
      cq_index = (cq_first + job.number) % int'(RingEntries);
      void'(mem_cfg.shadow.add(job.number, "cpl", cq_base + 64'(cq_index) * CplBytes, CplBytes));
      pending.push_back(job);
      return job;
    endfunction

    function void attach_bits(lup_sb_job job, lup_plant plant);
      for (int u = 0; u < job.desc.users; u++) job.tx_bits[u] = plant.bits[u];
      job.have_bits = 1'b1;
    endfunction

    protected function void compare_field(lup_sb_job job, string name, longint unsigned seen,
                                          longint unsigned expected);
      if (seen != expected)
        report.error($sformatf(
                     "job %0d (ring %0d): completion %s is 0x%0x, expected 0x%0x",
                     job.number,
                     job.ring_index,
                     name,
                     seen,
                     expected
                     ));
    endfunction

    // the block's LLRs in the layout of the model's file
    protected function void dump_block_llrs(lup_sb_job job);
      lup_job_desc desc = job.desc;
      int fd = $fopen($sformatf("%sllr_block_%0d.txt", dump_prefix, job.number), "w");
      if (fd == 0) begin
        report.error($sformatf("cannot write block results under %s", dump_prefix));
        return;
      end
      for (int u = 0; u < desc.users; u++) begin
        for (int n = 0; n < desc.symbols * desc.nsc; n++) begin
          $fwrite(fd, "%0d %0d %0d", u, n / desc.nsc, n % desc.nsc);
          for (int q = 0; q < desc.qm[u]; q++)
          $fwrite(
              fd, " %0d", byte'(mem_cfg.mem.read8(desc.llr_addr(u, n / desc.nsc, n % desc.nsc, q)))
          );
          $fwrite(fd, "\n");
        end
      end
      $fclose(fd);
    endfunction

    // A killed job leaves its LLRs undefined. Every byte it wrote must still hold the
    // model's value, and none may be written twice, so only the unwritten ones are let go.
    function void check_llrs(lup_sb_job job, bit written_only = 1'b0);
      lup_job_desc desc = job.desc;
      int mismatches = 0;
      int user_mismatches[MaxUsers];
      int bit_mismatches[MaxUsers][8];
      foreach (user_mismatches[u]) user_mismatches[u] = 0;
      foreach (bit_mismatches[u, q]) bit_mismatches[u][q] = 0;
      if (dump_prefix != "") dump_block_llrs(job);
      for (int u = 0; u < desc.users; u++) begin
        lup_shadow_region region = mem_cfg.shadow.find(job.number, $sformatf("llr%0d", u));
        longint unsigned  bit_errors = 0;
        for (int n = 0; n < desc.symbols * desc.nsc; n++) begin
          for (int q = 0; q < desc.qm[u]; q++) begin
            int  index = n * desc.qm[u] + q;
            byte expected = job.result.llr[u][index];
            byte seen = byte'(mem_cfg.mem.read8(desc.llr_base[u] + longint'(index)));
            if (written_only && (region == null || !region.seen[index])) continue;
            if (written_only) llr_bytes_checked++;
            if (seen != expected && !job.is_free(desc.llr_base[u] + longint'(index))) begin
              mismatches++;
              user_mismatches[u]++;
              bit_mismatches[u][q]++;
              if (mismatches <= int'(MaxMismatches))
                report.error($sformatf(
                             "job %0d LLR mismatch: user %0d symbol %0d subcarrier %0d bit %0d expected %0d seen %0d",
                             job.number,
                             u,
                             n / desc.nsc,
                             n % desc.nsc,
                             q,
                             expected,
                             seen
                             ), $sformatf("LLR mismatch %0d", mismatches));
            end
            if (job.have_bits && ((expected > 0) == (job.tx_bits[u][index] != 0) || expected == 0))
              bit_errors++;
          end
        end
        if (user_mismatches[u] > 0) begin
          string text = "";
          for (int q = 0; q < desc.qm[u]; q++)
          text = {text, $sformatf(" %0d", bit_mismatches[u][q])};
          $display("scoreboard: job %0d user %0d: %0d LLR mismatches, per bit:%s", job.number, u,
                   user_mismatches[u], text);
        end
        if (!written_only) llr_bytes_checked += desc.llr_bytes(u);
        if (region == null)
          report.error($sformatf("job %0d user %0d has no shadow region", job.number, u));
        else if (region.unwritten() != 0 && !written_only)
          report.error($sformatf(
                       "job %0d user %0d: %0d LLR bytes never written, first 0x%012x",
                       job.number,
                       u,
                       region.unwritten(),
                       region.first_unwritten()
                       ));
        if (job.have_bits) begin
          real rate = real'(bit_errors) / real'(desc.llr_bytes(u));
          $display("scoreboard: job %0d user %0d Q %0d model bit error rate %.2e", job.number, u,
                   desc.qm[u], rate);
          if (rate > max_bit_error_rate && desc.stride == 5)
            report.error($sformatf(
                         "job %0d user %0d: model bit error rate %.2e above %.1e",
                         job.number,
                         u,
                         rate,
                         max_bit_error_rate
                         ));
        end
      end
      if (mismatches > 0)
        report.error($sformatf(
                     "job %0d: %0d LLR bytes differ from the model", job.number, mismatches));
    endfunction

    protected function longint unsigned field(longint unsigned addr, int bytes);
      longint unsigned value = 0;
      for (int i = bytes - 1; i >= 0; i--)
      value = (value << 8) | 64'(mem_cfg.mem.read8(addr + 64'(i)));
      return value;
    endfunction

    // The entry write of the job gets an error response, so the next job's entry takes its
    // ring index. Its LLRs are still checked, and its write still counts a sequence number.
    function void lose_entry(lup_sb_job lost);
      bit behind = 1'b0;
      foreach (pending[i]) begin
        if (behind) begin
          lup_shadow_region region = mem_cfg.shadow.find(pending[i].number, "cpl");
          longint unsigned  index = (region.lo - cq_base) / CplBytes;
          index = (index + RingEntries - 1) % RingEntries;
          region.lo = cq_base + index * CplBytes;
          region.hi = region.lo + CplBytes;
        end
        if (pending[i] == lost) behind = 1'b1;
      end
      lost.entry_lost = 1'b1;
      cq_first--;
    endfunction

    protected function void retire_lost(lup_sb_job job);
      if (job.check_llrs) check_llrs(job, job.killed() || job.other_status.size() > 0);
      mem_cfg.shadow.remove_job(job.number);
      job.entry_sequence = int'(next_sequence);
      next_sequence++;
      jobs_checked++;
    endfunction

    function void retire_lost_jobs();
      while (pending.size() > 0 && pending[0].entry_lost) retire_lost(pending.pop_front());
    endfunction

    // checks the next completion entry in order and returns its job
    function lup_sb_job check_completion(int cq_index);
      longint unsigned addr = cq_base + longint'(cq_index) * CplBytes;
      lup_sb_job job;
      retire_lost_jobs();
      if (pending.size() == 0) begin
        report.error($sformatf("completion entry %0d with no job pending", cq_index));
        return null;
      end
      job = pending.pop_front();
      begin
        int seen_status = int'(field(addr + CplStatus, 1));
        if (seen_status != job.status && job.allows(seen_status)) begin
          job.status = seen_status;
          if (seen_status != JobDescError) job.detail = 0;
          if (job.killed()) job.check_stats = 1'b0;
        end
      end
      job.entry_sequence = int'(next_sequence);
      job.entry_saturations = field(addr + CplSaturations, 4);
      job.entry_floors = field(addr + CplFloors, 4);
      job.entry_gated = field(addr + CplGated, 4);
      compare_field(job, "cookie", field(addr + CplCookie, 8), job.desc.cookie);
      compare_field(job, "status", field(addr + CplStatus, 1), longint'(job.status));
      compare_field(job, "detail", field(addr + CplDetail, 1), longint'(job.detail));
      compare_field(job, "ring index", field(addr + CplIndex, 1), longint'(job.ring_index));
      compare_field(job, "reserved byte", field(addr + CplReserved0, 1), 0);
      compare_field(job, "sequence", field(addr + CplSequence, 4), longint'(next_sequence));
      compare_field(job, "reserved word", field(addr + CplReserved1, 4), 0);
      if (job.check_llrs)
        $display(
            "scoreboard: job %0d model saturations %0d (fft %0d, bpu %0d, eq %0d, llr %0d), floors %0d, gated %0d",
            job.number,
            job.result.saturations,
            job.result.fft_saturations,
            job.result.bpu_saturations,
            job.result.eq_saturations,
            job.result.llr_saturations,
            job.result.floors,
            job.result.gated
        );
      if (job.check_stats) begin
        longint unsigned saturations = job.check_llrs ? job.result.saturations : 0;
        longint unsigned floors = job.check_llrs ? job.result.floors : 0;
        longint unsigned gated = job.check_llrs ? job.result.gated : 0;
        compare_field(job, "saturations", field(addr + CplSaturations, 4),
                      saturations > 64'hffff_ffff ? 64'hffff_ffff : saturations);
        compare_field(job, "floors", field(addr + CplFloors, 4),
                      floors > 64'hffff_ffff ? 64'hffff_ffff : floors);
        compare_field(job, "gated", field(addr + CplGated, 4),
                      gated > 64'hffff_ffff ? 64'hffff_ffff : gated);
      end
      if (job.check_llrs) check_llrs(job, job.killed());
      mem_cfg.shadow.remove_job(job.number);
      next_sequence++;
      jobs_checked++;
      return job;
    endfunction
  endclass

endpackage
