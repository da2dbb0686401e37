[tasks]
acquire
early
late
reach
late_pdr
late_k

[options]
acquire: mode prove
acquire: depth 4
early: mode bmc
early: depth 10
late: mode bmc
late: depth 18
late_pdr: mode prove
late_k: mode prove
late_k: depth 4
reach: mode cover
reach: depth 10

[engines]
acquire: smtbmc yices
early: abc bmc3
late: abc bmc3
late_pdr: abc pdr
late_k: smtbmc yices
reach: smtbmc yices

[script]
acquire: read_slang --no-implicit-memories -DSYNTHESIS -DFORMAL -DSCOPE_CHECK_ACQUIRE bzm_pkg.sv bzm_scope.sv scope_check.sv scope_bind.sv scope_fence_harness.sv --top scope_fence_harness
early: read_slang --no-implicit-memories -DSYNTHESIS -DFORMAL -DSCOPE_CHECK_EARLY bzm_pkg.sv bzm_scope.sv scope_check.sv scope_bind.sv scope_fence_harness.sv --top scope_fence_harness
late: read_slang --no-implicit-memories -DSYNTHESIS -DFORMAL -DSCOPE_CHECK_LATE bzm_pkg.sv bzm_scope.sv scope_check.sv scope_bind.sv scope_fence_harness.sv --top scope_fence_harness
reach: read_slang --no-implicit-memories -DSYNTHESIS -DFORMAL bzm_pkg.sv bzm_scope.sv scope_check.sv scope_bind.sv scope_fence_harness.sv --top scope_fence_harness
late_pdr: read_slang --no-implicit-memories -DSYNTHESIS -DFORMAL -DSCOPE_CHECK_LATE bzm_pkg.sv bzm_scope.sv scope_check.sv scope_bind.sv scope_fence_harness.sv --top scope_fence_harness
late_k: read_slang --no-implicit-memories -DSYNTHESIS -DFORMAL -DSCOPE_CHECK_ACQUIRE -DSCOPE_CHECK_EARLY -DSCOPE_CHECK_LATE bzm_pkg.sv bzm_scope.sv scope_check.sv scope_bind.sv scope_fence_harness.sv --top scope_fence_harness
prep -top scope_fence_harness

[files]
build/formal/pkg/scope_fence/bzm_pkg.sv
rtl/bzm_scope.sv
dv/formal/scope_check.sv
dv/formal/scope_bind.sv
dv/formal/scope_fence_harness.sv
