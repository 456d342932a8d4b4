rtl/common/lup_fifo.sv
dv/formal/lup_fifo_props.sv
dv/formal/lup_fifo_sim_tb.sv
