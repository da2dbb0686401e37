# CHUNK BUFFER OF THE ATOMIC UNIT
# Verilator build, then both simulators on each seed. Verilator starts the flops that
# reset leaves alone from random values, and the simulator from X. A run passes only
# with its PASS line.
AMO_BUF_OUT := $(UNIT_OUT)/amo_buf

.PHONY: unit-amo-buf

unit-test: unit-amo-buf

unit-amo-buf:
	@mkdir -p $(AMO_BUF_OUT)
	$(VL_BINARY) --x-initial unique --x-assign unique --Mdir $(AMO_BUF_OUT)/vl -o tb -f dv/unit/amo_buf/files.f dv/unit/amo_buf/tb.sv --top-module tb \
	  > $(AMO_BUF_OUT)/vl-build.log 2>&1 || (tail -30 $(AMO_BUF_OUT)/vl-build.log; exit 1)
	@for s in $(UNIT_SEEDS); do \
	  echo "unit amo_buf verilator seed $$s"; \
	  $(AMO_BUF_OUT)/vl/tb +verilator+rand+reset+2 +verilator+seed+$$s +seed=$$s > $(AMO_BUF_OUT)/vl-$$s.log 2>&1 \
	    || { tail -20 $(AMO_BUF_OUT)/vl-$$s.log; exit 1; }; \
	  grep -q '^PASS ' $(AMO_BUF_OUT)/vl-$$s.log || { tail -20 $(AMO_BUF_OUT)/vl-$$s.log; exit 1; }; \
	  grep '^hot chunk' $(AMO_BUF_OUT)/vl-$$s.log; \
	  echo "unit amo_buf simulator seed $$s"; \
	  $(SIM) -f dv/unit/amo_buf/files.f dv/unit/amo_buf/tb.sv --top tb --seed $$s +seed=$$s \
	    > $(AMO_BUF_OUT)/sim-$$s.log 2>&1 || { tail -20 $(AMO_BUF_OUT)/sim-$$s.log; exit 1; }; \
	  grep -q '^PASS ' $(AMO_BUF_OUT)/sim-$$s.log || { tail -20 $(AMO_BUF_OUT)/sim-$$s.log; exit 1; }; \
	done
