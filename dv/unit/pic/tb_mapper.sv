module tb_mapper;
  import lup_pkg::*;

  localparam int NumSymbols = 4000;
  localparam int Latency = 20;

  typedef struct {
    int  bits;
    byte prior[SymbolBits];
    int  mean_re;
    int  mean_im;
    int  variance;
  } symbol_t;

  `include "unit_bench.svh"

  logic valid;
  logic [QmWidth-1:0] bits;
  logic [SymbolBits-1:0][PriorWidth-1:0] prior;
  logic out_valid;
  cplx16_t mean;
  logic [SoftVarWidth-1:0] variance;

  lup_pic_mapper u_dut (
    .clk_i  (clk),
    .rst_ni (rst_n),
    .valid_i(valid),
    .bits_i (bits),
    .prior_i(prior),
    .valid_o(out_valid),
    .mean_o (mean),
    .var_o  (variance)
  );

  lup_model_pkg::lup_ref_model model;
  longint tanh_table[129];
  longint sech_table[129];
  symbol_t expected[$];
  int checked;
  int seen_bits[4];
  int zero_cases;
  int saturated_cases;

  function automatic longint rs(longint x, int k);
    return (x + (longint'(1) <<< (k - 1))) >>> k;
  endfunction

  function automatic longint round_half_up(real v);
    return longint'($floor(v + 0.5));
  endfunction

  // the soft mapper of the number format specification, written from its text
  function automatic void soft_symbol(ref symbol_t sym);
    int m = sym.bits / 2;
    longint norm_mean[4] = '{46341, 41449, 40450, 40211};
    longint norm_var[4] = '{32768, 26214, 24966, 24672};
    longint axis_mean[2];
    longint axis_var[2];
    for (int axis = 0; axis < 2; axis++) begin
      longint t[4];
      longint s[4];
      longint a[4];
      for (int k = 0; k < m; k++) begin
        int b = int'(sym.prior[2*k+axis]);
        t[k] = b >= 0 ? tanh_table[b] : -tanh_table[-b];
        s[k] = sech_table[b>=0?b :-b];
      end
      a[m-1] = 4096;
      for (int k = m - 2; k >= 0; k--) begin
        a[k] = (longint'(1) <<< (m - 1 - k + 12)) - rs(t[k+1] * a[k+1], 12);
      end
      axis_mean[axis] = t[0] * a[0];
      axis_var[axis]  = 0;
      for (int k = 0; k < m; k++) axis_var[axis] += s[k] * rs(a[k] * a[k], 12);
    end
    sym.mean_re  = int'(rs(axis_mean[0] * norm_mean[m-1], 25 + m));
    sym.mean_im  = int'(rs(axis_mean[1] * norm_mean[m-1], 25 + m));
    sym.variance = int'(rs((axis_var[0] + axis_var[1]) * norm_var[m-1], 24 + 2 * m));
  endfunction

  function automatic bit all_zero(symbol_t sym);
    foreach (sym.prior[q]) if (sym.prior[q] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // the reference model gives the expected values, and the bench's own formulas must agree
  function automatic void check_model(ref symbol_t sym);
    byte prior_bytes[lup_model_pkg::MaxBitsPerSymbol];
    shortint mean_re;
    shortint mean_im;
    int unsigned variance_value;
    foreach (prior_bytes[q]) prior_bytes[q] = sym.prior[q];
    model.soft_map(sym.bits, prior_bytes, mean_re, mean_im, variance_value);
    if (int'(mean_re) != sym.mean_re || int'(mean_im) != sym.mean_im ||
        int'(variance_value) != sym.variance) begin
      $error("model and bench differ: %0d %0d %0d against %0d %0d %0d", mean_re, mean_im,
             variance_value, sym.mean_re, sym.mean_im, sym.variance);
      errors++;
    end
    sym.mean_re  = int'(mean_re);
    sym.mean_im  = int'(mean_im);
    sym.variance = int'(variance_value);
  endfunction

  function automatic byte random_prior(int kind);
    case (kind)
      0: return 8'sd0;
      1: return pick(2) == 0 ? 8'sd127 : -8'sd128;
      2: return byte'(int'($urandom_range(84, 0)) - 42);
      default: return byte'($urandom());
    endcase
  endfunction

  initial begin
    start_bench();
    model = new(1'b0, 1'b1);
    for (int i = 0; i < 129; i++) begin
      tanh_table[i] = round_half_up(4096.0 * $tanh(real'(i) / 8.0));
      sech_table[i] = round_half_up(4096.0 / ($cosh(real'(i) / 8.0) ** 2));
    end
    valid = 1'b0;
    bits = '0;
    prior = '0;
    checked = 0;
    zero_cases = 0;
    saturated_cases = 0;
    foreach (seen_bits[m]) seen_bits[m] = 0;
    apply_reset();
    for (int n = 0; n < NumSymbols; n++) begin
      automatic symbol_t sym;
      automatic int kind = pick(4);
      sym.bits = 2 * (1 + pick(4));
      foreach (sym.prior[q]) sym.prior[q] = random_prior(kind);
      soft_symbol(sym);
      check_model(sym);
      if (kind == 0) zero_cases++;
      if (kind == 1) saturated_cases++;
      seen_bits[sym.bits/2-1]++;
      expected.push_back(sym);
      @(negedge clk);
      valid = 1'b1;
      bits  = QmWidth'(sym.bits);
      foreach (sym.prior[q]) prior[q] = sym.prior[q];
      // gaps now and then
      if (pick(4) == 0) begin
        @(negedge clk);
        valid = 1'b0;
        bits  = QmWidth'(2 * (1 + pick(4)));
        prior = {$urandom(), $urandom()};
      end
    end
    @(negedge clk);
    valid = 1'b0;
    repeat (Latency + 5) @(posedge clk);
    if (expected.size() != 0 || checked != NumSymbols) begin
      $error("%0d symbols checked of %0d, %0d outstanding", checked, NumSymbols, expected.size());
      errors++;
    end
    foreach (seen_bits[m]) begin
      if (seen_bits[m] == 0) begin
        $error("stimulus missed a case: no symbol of %0d bits", 2 * (m + 1));
        errors++;
      end
    end
    if (zero_cases == 0 || saturated_cases == 0) begin
      $error("stimulus missed a case: %0d zero, %0d saturated", zero_cases, saturated_cases);
      errors++;
    end
    $display("%0d symbols checked, %0d with zero priors, %0d saturated", checked, zero_cases,
             saturated_cases);
    finish_test();
  end

  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      if (expected.size() == 0) begin
        $error("soft symbol without a request");
        errors++;
      end else begin
        automatic symbol_t sym = expected.pop_front();
        if (int'(mean.re) != sym.mean_re || int'(mean.im) != sym.mean_im ||
            int'(variance) != sym.variance) begin
          if (errors < 20) begin
            $error("%0d bits, priors %p: mean %0d %0d variance %0d, expected %0d %0d %0d", sym.bits,
                   sym.prior, mean.re, mean.im, variance, sym.mean_re, sym.mean_im, sym.variance);
          end
          errors++;
        end
        if (all_zero(sym) && (sym.mean_re != 0 || sym.mean_im != 0 || sym.variance != 16384)) begin
          $error("zero priors give mean %0d variance %0d", sym.mean_re, sym.variance);
          errors++;
        end
        checked++;
      end
    end
  end

endmodule
