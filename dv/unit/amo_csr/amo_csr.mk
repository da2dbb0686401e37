# REGISTERS OF THE ATOMIC UNIT
# C++ harness, so the register header and the RTL are checked together.
AMO_CSR_OUT := $(UNIT_OUT)/amo_csr

.PHONY: unit-amo-csr

unit-test: unit-amo-csr

unit-amo-csr:
	@mkdir -p $(AMO_CSR_OUT)
	$(VERILATOR) --cc --exe --build -j $(JOBS) --assert -x-initial unique -x-assign unique \
	  --top-module amo_csr_harness --Mdir $(AMO_CSR_OUT) -o tb -CFLAGS -I$(CURDIR)/include \
	  -f dv/unit/amo_csr/files.f dv/unit/amo_csr/tb.cpp > $(AMO_CSR_OUT)/build.log 2>&1 \
	  || (tail -30 $(AMO_CSR_OUT)/build.log; exit 1)
	@for s in $(UNIT_SEEDS); do \
	  echo "unit amo_csr verilator seed $$s"; \
	  $(AMO_CSR_OUT)/tb +seed=$$s +verilator+rand+reset+2 +verilator+seed+$$s > $(AMO_CSR_OUT)/run-$$s.log 2>&1 \
	    || { tail -20 $(AMO_CSR_OUT)/run-$$s.log; exit 1; }; \
	  grep -q '^PASS ' $(AMO_CSR_OUT)/run-$$s.log || { tail -20 $(AMO_CSR_OUT)/run-$$s.log; exit 1; }; \
	done
