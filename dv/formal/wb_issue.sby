[tasks]
prove
reach

[options]
prove: mode prove
reach: mode cover
reach: depth 16

[engines]
prove: abc pdr
reach: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -DWB_ISSUE bzm_pkg.sv bzm_ram_1r1w.sv bzm_wb.sv bzm_axi_read.sv wb_issue_harness.sv --top wb_issue_harness
prep -top wb_issue_harness

[files]
build/formal/pkg/wb_issue/bzm_pkg.sv
rtl/bzm_ram_1r1w.sv
rtl/bzm_wb.sv
rtl/bzm_axi_read.sv
dv/formal/wb_issue_harness.sv
