+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
rtl/ecc/gr_secded_pkg.sv
rtl/ecc/gr_secded_enc.sv
rtl/ecc/gr_secded_dec.sv
rtl/common/gr_mem_1r1w.sv
rtl/common/gr_ram_1r1w.sv
rtl/route/gr_route_tables.sv
rtl/route/gr_route.sv
dv/unit/route/tb_route.sv
