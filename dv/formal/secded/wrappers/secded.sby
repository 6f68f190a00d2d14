# Both wrappers store the check bits and decode what they read back. The codec
# itself is proved at every width by gr_secded_codec_check.
[tasks]
sp_11
tp_11

[options]
mode prove
depth 4

[engines]
smtbmc

[script]
plugin -i slang
sp_11: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/ecc/gr_secded_pkg.sv rtl/ecc/gr_secded_enc.sv rtl/ecc/gr_secded_dec.sv rtl/common/gr_ram_sp.sv rtl/common/gr_ram_1r1w.sv gr_mem_sp_fault.sv gr_mem_1r1w_fault.sv gr_secded_miter.sv --top gr_secded_miter -G WIDTH=11 -G TWO_PORT=0
tp_11: read_slang --ignore-assertions -I rtl/pkg rtl/pkg/gr_pkg.sv rtl/ecc/gr_secded_pkg.sv rtl/ecc/gr_secded_enc.sv rtl/ecc/gr_secded_dec.sv rtl/common/gr_ram_sp.sv rtl/common/gr_ram_1r1w.sv gr_mem_sp_fault.sv gr_mem_1r1w_fault.sv gr_secded_miter.sv --top gr_secded_miter -G WIDTH=11 -G TWO_PORT=1
read_verilog -formal gr_secded_check.v
prep -top gr_secded_check
async2sync

[files]
rtl/pkg/gr_pkg.sv ../../../../rtl/pkg/gr_pkg.sv
rtl/ecc/gr_secded_pkg.sv ../../../../rtl/ecc/gr_secded_pkg.sv
rtl/ecc/gr_secded_enc.sv ../../../../rtl/ecc/gr_secded_enc.sv
rtl/ecc/gr_secded_dec.sv ../../../../rtl/ecc/gr_secded_dec.sv
rtl/common/gr_ram_sp.sv ../../../../rtl/common/gr_ram_sp.sv
rtl/common/gr_ram_1r1w.sv ../../../../rtl/common/gr_ram_1r1w.sv
gr_mem_sp_fault.sv
gr_mem_1r1w_fault.sv
gr_secded_miter.sv
gr_secded_check.v
