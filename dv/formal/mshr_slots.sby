[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL bzm_pkg.sv bzm_ram_1r1w.sv bzm_mshr_slots.sv mshr_slots_check.sv mshr_slots_harness.sv --top mshr_slots_harness
prep -top mshr_slots_harness

[files]
build/formal/pkg/mshr_slots/bzm_pkg.sv
rtl/bzm_ram_1r1w.sv
rtl/bzm_mshr_slots.sv
dv/formal/mshr_slots_check.sv
dv/formal/mshr_slots_harness.sv
