[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -DFORMAL bzm_mshr_fifo.sv mshr_fifo_check.sv mshr_fifo_harness.sv --top mshr_fifo_harness
prep -top mshr_fifo_harness

[files]
rtl/bzm_mshr_fifo.sv
dv/formal/mshr_fifo_check.sv
dv/formal/mshr_fifo_harness.sv
