[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 6
reach: mode cover
reach: depth 8

[engines]
smtbmc yices

[script]
prove: read_slang -DSYNTHESIS -DFORMAL -DMSHR_CHECK_OPEN -DMSHR_INDUCTION bzm_pkg.sv bzm_ram_1r1w.sv bzm_mshr_slots.sv bzm_mshr_fifo.sv bzm_mshr_cam.sv bzm_mshr.sv mshr_file_check.sv mshr_file_bind.sv mshr_file_harness.sv --top mshr_file_harness
reach: read_slang -DSYNTHESIS -DFORMAL bzm_pkg.sv bzm_ram_1r1w.sv bzm_mshr_slots.sv bzm_mshr_fifo.sv bzm_mshr_cam.sv bzm_mshr.sv mshr_file_check.sv mshr_file_bind.sv mshr_file_harness.sv --top mshr_file_harness
prep -top mshr_file_harness

[files]
build/formal/pkg/mshr_open/bzm_pkg.sv
rtl/bzm_ram_1r1w.sv
rtl/bzm_mshr_slots.sv
rtl/bzm_mshr_fifo.sv
rtl/bzm_mshr_cam.sv
rtl/bzm_mshr.sv
dv/formal/mshr_file_check.sv
dv/formal/mshr_file_bind.sv
dv/formal/mshr_file_harness.sv
