+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
rtl/ecc/gr_secded_pkg.sv
rtl/ecc/gr_secded_enc.sv
rtl/ecc/gr_secded_dec.sv
rtl/common/gr_mem_1r1w.sv
rtl/common/gr_ram_1r1w.sv
rtl/ecc/gr_ecc.sv
dv/unit/ecc/tb_gr_ecc.sv
