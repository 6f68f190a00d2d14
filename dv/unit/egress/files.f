+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
rtl/common/gr_rr_arb.sv
rtl/common/gr_fifo.sv
rtl/common/gr_delay.sv
rtl/common/gr_crc16.sv
rtl/egress/gr_egress_arb.sv
rtl/egress/gr_egress_credit.sv
rtl/egress/gr_egress_deficit.sv
rtl/egress/gr_egress_return.sv
rtl/egress/gr_egress_out.sv
rtl/egress/gr_egress.sv
dv/unit/egress/tb_gr_egress.sv
dv/formal/egress/gr_egress_credit_check.sv
dv/formal/egress/gr_egress_credit_bind.sv
