+incdir+rtl
dv/gate/dvr_gate_reset_tb.sv
