rtl/pkg/gr_pkg.sv
+incdir+rtl/pkg
rtl/ecc/gr_secded_pkg.sv
rtl/ecc/gr_secded_enc.sv
rtl/ecc/gr_secded_dec.sv
rtl/common/gr_mem_sp.sv
rtl/common/gr_ram_sp.sv
rtl/common/gr_mem_1r1w.sv
rtl/common/gr_ram_1r1w.sv
rtl/common/gr_fifo.sv
rtl/common/gr_rr_arb.sv
rtl/ibuf/gr_ibuf_credit.sv
rtl/ibuf/gr_ibuf_free.sv
rtl/ibuf/gr_ibuf_announce.sv
rtl/ibuf/gr_ibuf_enq.sv
rtl/ibuf/gr_ibuf_account.sv
rtl/ibuf/gr_ibuf_deq.sv
rtl/ibuf/gr_ibuf.sv
dv/unit/ibuf/tb_ibuf.sv
dv/formal/ibuf/gr_ibuf_capacity_check.sv
dv/formal/ibuf/gr_ibuf_capacity_bind.sv
