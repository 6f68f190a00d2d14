[options]
splitnets on

[gold]
plugin -i slang
read_slang --ignore-assertions gold/rtl/pkg/gr_pkg.sv gold/rtl/xbar/gr_xbar_tree.sv gr_equiv_xbar_tree.sv --top gr_equiv_xbar_tree -G LEAVES=@LEAVES@
prep -top gr_equiv_xbar_tree

[gate]
plugin -i slang
read_slang --ignore-assertions gate/rtl/pkg/gr_pkg.sv gate/rtl/xbar/gr_xbar_tree.sv gr_equiv_xbar_tree.sv --top gr_equiv_xbar_tree -G LEAVES=@LEAVES@
prep -top gr_equiv_xbar_tree

[strategy sat]
use sat
depth 1
