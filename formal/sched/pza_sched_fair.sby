[options]
mode prove

[engines]
abc pdr

[script]
read_slang pza_pkg.sv pza_rr_arb.sv pza_sched_fair_formal.sv --top pza_sched_fair_formal
prep -top pza_sched_fair_formal

[files]
../../rtl/pza_pkg.sv
../../rtl/lib/pza_rr_arb.sv
pza_sched_fair_formal.sv
