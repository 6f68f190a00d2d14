+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
rtl/ecc/gr_secded_pkg.sv
rtl/ecc/gr_secded_enc.sv
rtl/ecc/gr_secded_dec.sv
rtl/common/gr_mem_1r1w.sv
dv/models/fakeregfile_32x46.sv
dv/models/fakeregfile_64x64.sv
dv/models/fakeregfile_128x64.sv
rtl/common/gr_ram_1r1w.sv
rtl/stats/gr_stats_acc.sv
rtl/stats/gr_stats.sv
rtl/csr/gr_csr_drop.sv
rtl/csr/gr_csr_regs.sv
rtl/csr/gr_csr_events.sv
rtl/csr/gr_csr.sv
dv/unit/csr/tb_csr_status_order.sv
