+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
rtl/common/gr_fifo.sv
rtl/common/gr_crc16.sv
rtl/ingress/gr_ingress.sv
dv/unit/ingress/tb_ingress_crd_fall.sv
