# last_odd_q differs only in its reset value. The proof shows that no continuation read,
# the only reader of last_odd_q, comes before the packet start that writes it.
[options]
mode prove

[engines]
smtbmc

[script]
plugin -i slang
read_slang --ignore-assertions -I gold/rtl/pkg gold/rtl/pkg/gr_pkg.sv gold/rtl/common/gr_rr_arb.sv gold/rtl/common/gr_fifo.sv gold/rtl/common/gr_delay.sv gold/rtl/common/gr_crc16.sv gold/rtl/egress/gr_egress.sv gr_equiv_types.sv gr_equiv_egress_unread.sv --top gr_equiv_egress_unread
read_verilog -formal -DMITER=gr_equiv_egress_unread gr_equiv_check.v
prep -top gr_equiv_check
async2sync

[files]
gold
gr_equiv_types.sv
gr_equiv_egress_unread.sv
gr_equiv_check.v
