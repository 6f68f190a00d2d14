[options]
splitnets on

[gold]
plugin -i slang
read_slang --ignore-assertions -I gold/rtl/pkg gold/rtl/pkg/gr_pkg.sv gold/rtl/common/gr_rr_arb.sv gold/rtl/ibuf/gr_ibuf_credit.sv gr_equiv_ibuf_credit.sv --top gr_equiv_ibuf_credit -G CFG=gr_pkg::@CFG@
prep -top gr_equiv_ibuf_credit
flatten
async2sync

[gate]
plugin -i slang
read_slang --ignore-assertions -I gate/rtl/pkg gate/rtl/pkg/gr_pkg.sv gate/rtl/common/gr_rr_arb.sv gate/rtl/ibuf/gr_ibuf_credit.sv gr_equiv_ibuf_credit.sv --top gr_equiv_ibuf_credit -G CFG=gr_pkg::@CFG@
prep -top gr_equiv_ibuf_credit
flatten
async2sync

[strategy sat]
use sat
depth 2
