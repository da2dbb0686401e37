[tasks]
prove
reach

[options]
prove: mode prove
prove: depth 8
reach: mode cover
reach: depth 14

[engines]
smtbmc yices

[script]
prove: read_slang --no-implicit-memories -DSYNTHESIS -DFORMAL -DSCOPE_CHECK_ACQUIRE -DSCOPE_CHECK_EARLY -DSCOPE_CHECK_LATE bzm_pkg.sv bzm_scope.sv scope_check.sv scope_bind.sv scope_fence_harness.sv --top scope_fence_harness
reach: read_slang --no-implicit-memories -DSYNTHESIS -DFORMAL bzm_pkg.sv bzm_scope.sv scope_check.sv scope_bind.sv scope_fence_harness.sv --top scope_fence_harness
prep -top scope_fence_harness

[files]
build/formal/pkg/scope_fence/bzm_pkg.sv
rtl/bzm_scope.sv
dv/formal/scope_check.sv
dv/formal/scope_bind.sv
dv/formal/scope_fence_harness.sv
