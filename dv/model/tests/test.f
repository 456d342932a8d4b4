-f dv/model/model.f
dv/model/tests/lup_model_test_pkg.sv
dv/model/tests/lup_model_fft_tb.sv
dv/model/tests/lup_model_bpu_tb.sv
dv/model/tests/lup_model_llr_tb.sv
dv/model/tests/lup_model_job_tb.sv
dv/model/tests/lup_model_cross_tb.sv
dv/model/tests/lup_model_sets_tb.sv
dv/model/tests/lup_model_soft_tb.sv
