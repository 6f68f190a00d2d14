+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
rtl/ecc/gr_secded_pkg.sv
rtl/ecc/gr_secded_enc.sv
rtl/ecc/gr_secded_dec.sv
rtl/common/gr_mem_sp.sv
rtl/common/gr_ram_sp.sv
rtl/common/gr_mem_1r1w.sv
rtl/common/gr_ram_1r1w.sv
rtl/common/gr_fifo.sv
rtl/common/gr_rr_arb.sv
rtl/common/gr_crc16.sv
rtl/common/gr_rst_sync.sv
rtl/common/gr_delay.sv
rtl/ingress/gr_ingress.sv
rtl/route/gr_route_tables.sv
rtl/route/gr_route.sv
rtl/ibuf/gr_ibuf_credit.sv
rtl/ibuf/gr_ibuf_free.sv
rtl/ibuf/gr_ibuf_announce.sv
rtl/ibuf/gr_ibuf_enq.sv
rtl/ibuf/gr_ibuf_account.sv
rtl/ibuf/gr_ibuf_deq.sv
rtl/ibuf/gr_ibuf.sv
rtl/sched/gr_sched_xpoint.sv
rtl/sched/gr_sched_row.sv
rtl/sched/gr_sched_admit.sv
rtl/sched/gr_sched_class_pick.sv
rtl/sched/gr_sched_out.sv
rtl/sched/gr_sched.sv
rtl/xbar/gr_xbar_tree.sv
rtl/xbar/gr_xbar_out.sv
rtl/xbar/gr_xbar.sv
rtl/obuf/gr_obuf_free.sv
rtl/obuf/gr_obuf_queues.sv
rtl/obuf/gr_obuf_context.sv
rtl/obuf/gr_obuf_walk.sv
rtl/obuf/gr_obuf_read.sv
rtl/obuf/gr_obuf_account.sv
rtl/obuf/gr_obuf.sv
rtl/egress/gr_egress_arb.sv
rtl/egress/gr_egress_credit.sv
rtl/egress/gr_egress_deficit.sv
rtl/egress/gr_egress_return.sv
rtl/egress/gr_egress_out.sv
rtl/egress/gr_egress.sv
rtl/csr/gr_csr_drop.sv
rtl/csr/gr_csr_regs.sv
rtl/csr/gr_csr_events.sv
rtl/csr/gr_csr.sv
rtl/stats/gr_stats_acc.sv
rtl/stats/gr_stats.sv
rtl/ecc/gr_ecc.sv
rtl/core/gr_in_slice.sv
rtl/core/gr_out_slice.sv
rtl/core/gr_core.sv
rtl/core/gr_core_layout.sv
