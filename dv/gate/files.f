-f rtl/gr_core.f
dv/gate/gr_gate_tb.sv
