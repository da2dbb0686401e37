# FAR ENGINE OF THE ATOMIC UNIT
# Verilator build, then both simulators on each seed. A run passes only with its PASS line.
AMO_FAR_OUT := $(UNIT_OUT)/amo_far

.PHONY: unit-amo-far

unit-test: unit-amo-far

unit-amo-far:
	@mkdir -p $(AMO_FAR_OUT)
	$(VL_BINARY) --x-initial unique --x-assign unique --Mdir $(AMO_FAR_OUT)/vl -o tb -f dv/unit/amo_far/files.f dv/unit/amo_far/tb.sv --top-module tb \
	  > $(AMO_FAR_OUT)/vl-build.log 2>&1 || (tail -30 $(AMO_FAR_OUT)/vl-build.log; exit 1)
	@for s in $(UNIT_SEEDS); do \
	  echo "unit amo_far verilator seed $$s"; \
	  $(AMO_FAR_OUT)/vl/tb +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s > $(AMO_FAR_OUT)/vl-$$s.log 2>&1 \
	    || { tail -20 $(AMO_FAR_OUT)/vl-$$s.log; exit 1; }; \
	  grep -q '^PASS ' $(AMO_FAR_OUT)/vl-$$s.log || { tail -20 $(AMO_FAR_OUT)/vl-$$s.log; exit 1; }; \
	  grep -E '^(timing|error pair|outstanding limit|far pending|far events)' $(AMO_FAR_OUT)/vl-$$s.log; \
	  echo "unit amo_far simulator seed $$s"; \
	  $(SIM) -f dv/unit/amo_far/files.f dv/unit/amo_far/tb.sv --top tb --seed $$s +seed=$$s \
	    > $(AMO_FAR_OUT)/sim-$$s.log 2>&1 || { tail -20 $(AMO_FAR_OUT)/sim-$$s.log; exit 1; }; \
	  grep -q '^PASS ' $(AMO_FAR_OUT)/sim-$$s.log || { tail -20 $(AMO_FAR_OUT)/sim-$$s.log; exit 1; }; \
	done
