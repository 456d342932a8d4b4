`verilator_config
lint_off -rule DECLFILENAME -file "*dv/model/*"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/lup_model_pkg.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/model/tests/*_pkg.sv"
