rtl/pkg/gr_pkg.sv
+incdir+rtl/pkg
rtl/ecc/gr_secded_pkg.sv
rtl/ecc/gr_secded_enc.sv
rtl/ecc/gr_secded_dec.sv
rtl/common/gr_mem_sp.sv
rtl/common/gr_ram_sp.sv
rtl/common/gr_mem_1r1w.sv
rtl/common/gr_ram_1r1w.sv
rtl/common/gr_rr_arb.sv
rtl/obuf/gr_obuf_free.sv
rtl/obuf/gr_obuf_queues.sv
rtl/obuf/gr_obuf_context.sv
rtl/obuf/gr_obuf_walk.sv
rtl/obuf/gr_obuf_read.sv
rtl/obuf/gr_obuf_account.sv
rtl/obuf/gr_obuf.sv
dv/formal/obuf/gr_obuf_capacity_check.sv
dv/formal/obuf/gr_obuf_capacity_bind.sv
dv/unit/obuf/tb.sv
