+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
rtl/ecc/gr_secded_pkg.sv
rtl/ecc/gr_secded_enc.sv
rtl/ecc/gr_secded_dec.sv
rtl/common/gr_mem_1r1w.sv
rtl/common/gr_ram_1r1w.sv
rtl/stats/gr_stats_acc.sv
rtl/stats/gr_stats.sv
dv/unit/stats/tb_gr_stats.sv
