[tasks]
prove
reach
reach_rearm

[options]
# No trace is replayed from the AIGER witness, which took minutes in this unit.
aigsmt none
prove: mode prove
reach: mode bmc
reach: depth 14
reach: expect fail
reach_rearm: mode bmc
reach_rearm: depth 16
reach_rearm: expect fail

[engines]
prove: abc pdr
reach: abc bmc3
reach_rearm: abc bmc3

[script]
prove: read_slang -DSYNTHESIS -DFORMAL bzm_pkg.sv bzm_ram_1r1w.sv bzm_fair.sv fair_replay_harness.sv --top fair_replay_harness
reach: read_slang -DSYNTHESIS -DFORMAL -DFAIR_REACH bzm_pkg.sv bzm_ram_1r1w.sv bzm_fair.sv fair_replay_harness.sv --top fair_replay_harness
reach_rearm: read_slang -DSYNTHESIS -DFORMAL -DFAIR_REACH_REARM bzm_pkg.sv bzm_ram_1r1w.sv bzm_fair.sv fair_replay_harness.sv --top fair_replay_harness
prep -top fair_replay_harness

[files]
build/formal/pkg/fair_replay/bzm_pkg.sv
rtl/bzm_ram_1r1w.sv
rtl/bzm_fair.sv
dv/formal/fair_replay_harness.sv
