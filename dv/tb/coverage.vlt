`verilator_config

// The ASAP7 macro models stand in for macros that the layout places, so they are not design logic.
coverage_off -file "*/macros/*"

// The RAM wrapper picks its macro tiling with constant functions, which run only during
// elaboration although Verilator gives their bodies coverage points.
coverage_off -file "*/bzm_ram_1r1w.sv" -lines 24-67
