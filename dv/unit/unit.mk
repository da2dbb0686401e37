UNIT_SEEDS  ?= 1 2 3
UNIT_OUT    := $(BUILD)/unit
VL_BINARY   := $(VERILATOR) --binary --timing --assert -j $(JOBS) -Wno-fatal

.PHONY: unit-test unit-ram unit-csr unit-mshr unit-scope unit-plru unit-fair unit-amo-alu

unit-test: unit-ram unit-csr unit-mshr unit-scope unit-plru unit-fair unit-amo-alu

# Verilator build, then the simulator, on each seed
define unit_sv_rules
unit-$(1):
	@mkdir -p $(UNIT_OUT)/$(1)
	$(VL_BINARY) --Mdir $(UNIT_OUT)/$(1)/vl -o tb -f dv/unit/$(1)/files.f dv/unit/$(1)/tb.sv --top-module tb \
	  > $(UNIT_OUT)/$(1)/vl-build.log 2>&1 || (tail -30 $(UNIT_OUT)/$(1)/vl-build.log; exit 1)
	@for s in $(UNIT_SEEDS); do \
	  echo "unit $(1) verilator seed $$$$s"; \
	  $(UNIT_OUT)/$(1)/vl/tb +verilator+seed+$$$$s +seed=$$$$s > $(UNIT_OUT)/$(1)/vl-$$$$s.log 2>&1 \
	    || { tail -20 $(UNIT_OUT)/$(1)/vl-$$$$s.log; exit 1; }; \
	  echo "unit $(1) simulator seed $$$$s"; \
	  $(SIM) -f dv/unit/$(1)/files.f dv/unit/$(1)/tb.sv --top tb --seed $$$$s > $(UNIT_OUT)/$(1)/sim-$$$$s.log 2>&1 \
	    || { tail -20 $(UNIT_OUT)/$(1)/sim-$$$$s.log; exit 1; }; \
	done
endef

$(eval $(call unit_sv_rules,ram))
$(eval $(call unit_sv_rules,mshr))
$(eval $(call unit_sv_rules,scope))
$(eval $(call unit_sv_rules,plru))
$(eval $(call unit_sv_rules,fair))

# C++ harness, so the register header and the RTL are checked together
unit-csr:
	@mkdir -p $(UNIT_OUT)/csr
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert --public-flat-rw -x-initial unique -x-assign unique \
	  --top-module csr_harness --Mdir $(UNIT_OUT)/csr -o tb -CFLAGS -I$(CURDIR)/include \
	  -f dv/unit/csr/files.f dv/unit/csr/tb.cpp > $(UNIT_OUT)/csr/build.log 2>&1 \
	  || (tail -30 $(UNIT_OUT)/csr/build.log; exit 1)
	@for s in $(UNIT_SEEDS); do \
	  echo "unit csr verilator seed $$s"; \
	  $(UNIT_OUT)/csr/tb +seed=$$s +verilator+rand+reset+2 +verilator+seed+$$s > $(UNIT_OUT)/csr/run-$$s.log 2>&1 \
	    || { tail -20 $(UNIT_OUT)/csr/run-$$s.log; exit 1; }; \
	done

# Atomic unit ALU against its C++ reference, behind a model of the chunk buffer's RAM
# timing, built by Verilator and by the simulator
AMO_ALU_VFLAGS := --cc --exe --build -j $(JOBS) --assert -x-initial unique -x-assign unique \
  --top-module alu_harness -o tb -CFLAGS -O1 -f dv/unit/amo_alu/files.f dv/unit/amo_alu/tb.cpp

unit-amo-alu:
	@mkdir -p $(UNIT_OUT)/amo_alu/vl $(UNIT_OUT)/amo_alu/sim
	$(VERILATOR) $(AMO_ALU_VFLAGS) --Mdir $(UNIT_OUT)/amo_alu/vl > $(UNIT_OUT)/amo_alu/vl/build.log 2>&1 \
	  || (tail -30 $(UNIT_OUT)/amo_alu/vl/build.log; exit 1)
	$(SIM_VERILATE) $(AMO_ALU_VFLAGS) --Mdir $(UNIT_OUT)/amo_alu/sim > $(UNIT_OUT)/amo_alu/sim/build.log 2>&1 \
	  || (tail -30 $(UNIT_OUT)/amo_alu/sim/build.log; exit 1)
	@for s in $(UNIT_SEEDS); do \
	  for b in vl sim; do \
	    echo "unit amo_alu $$b seed $$s"; \
	    $(UNIT_OUT)/amo_alu/$$b/tb +seed=$$s +verilator+rand+reset+2 +verilator+seed+$$s > $(UNIT_OUT)/amo_alu/$$b/run-$$s.log 2>&1 \
	      || { tail -20 $(UNIT_OUT)/amo_alu/$$b/run-$$s.log; exit 1; }; \
	    grep -q '^PASS' $(UNIT_OUT)/amo_alu/$$b/run-$$s.log || { tail -20 $(UNIT_OUT)/amo_alu/$$b/run-$$s.log; exit 1; }; \
	    grep -e '^rate' -e '^f32' $(UNIT_OUT)/amo_alu/$$b/run-$$s.log; \
	  done; \
	done

include dv/unit/amo_buf/amo_buf.mk
include dv/unit/amo_far/amo_far.mk
include dv/unit/amo_csr/amo_csr.mk
