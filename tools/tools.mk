# Commands of the simulator, synthesis, router and equivalence checker
SIM          ?= poppy sim
SIM_VERILATE ?= poppy verilate
SYNTH        ?= gatesyn
SYNTH_LINT   ?= gatesyn lint --rules chip --no-latches
PNR          ?= laypnr
EQUIV        ?= eqcheck
SIM_ELAB     ?= poppy elab
