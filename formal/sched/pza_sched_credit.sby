[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 12
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16

[engines]
bmc: abc bmc3
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang pza_pkg.sv pza_rr_arb.sv pza_sched_credit.sv pza_sched_egress.sv pza_sched_credit_formal.sv --top pza_sched_credit_formal
prep -top pza_sched_credit_formal

[files]
../../rtl/pza_pkg.sv
../../rtl/lib/pza_rr_arb.sv
../../rtl/sched/pza_sched_credit.sv
../../rtl/sched/pza_sched_egress.sv
pza_sched_credit_formal.sv
