[options]
splitnets on

[gold]
plugin -i slang
read_slang --ignore-assertions gold/rtl/pkg/gr_pkg.sv gold/rtl/common/gr_rr_arb.sv gold/rtl/sched/gr_sched_class_pick.sv gold/rtl/sched/gr_sched_admit.sv gold/rtl/sched/gr_sched_out.sv --top gr_sched_out -G CFG=gr_pkg::@CFG@
prep -top gr_sched_out
flatten
async2sync

[gate]
plugin -i slang
read_slang --ignore-assertions gate/rtl/pkg/gr_pkg.sv gate/rtl/common/gr_rr_arb.sv gate/rtl/sched/gr_sched_class_pick.sv gate/rtl/sched/gr_sched_admit.sv gate/rtl/sched/gr_sched_out.sv --top gr_sched_out -G CFG=gr_pkg::@CFG@
prep -top gr_sched_out
flatten
async2sync

# The reservation nets are left out of the matching, so the admission counters' next state
# is compared from the fold inputs.
[match gr_sched_out]
gold-nomatch *reserve_*
gate-nomatch *reserve_*

[strategy sat]
use sat
depth 2
