+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
rtl/common/gr_rr_arb.sv
rtl/ibuf/gr_ibuf_credit.sv
dv/unit/ingress/tb_ibuf_credit_latency.sv
