+incdir+rtl/pkg
rtl/pkg/gr_pkg.sv
rtl/common/gr_ram_sp.sv
rtl/common/gr_ram_1r1w.sv
rtl/common/gr_fifo.sv
rtl/common/gr_rr_arb.sv
rtl/common/gr_crc16.sv
rtl/common/gr_rst_sync.sv
rtl/common/gr_delay.sv
rtl/core/gr_in_slice.sv
rtl/core/gr_out_slice.sv
rtl/core/gr_core.sv
rtl/core/gr_core_layout.sv
