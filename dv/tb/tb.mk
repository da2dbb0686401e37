TB_DIR      := dv/tb
TB_SRCS     := $(wildcard $(TB_DIR)/*.cpp)
TB_HDRS     := $(wildcard $(TB_DIR)/*.h) include/bzm_regs.h
TB_OUT      := $(BUILD)/tb
TB_LIST     ?= dv/tests/cases/regress.list
TB_KNOWN    ?= dv/tests/known_issues.list
# INIT_SEED replays the initial states of a regression (its base seed) or of a use-case run.
TB_INIT_BASE = $(if $(INIT_SEED),--init-seed $(INIT_SEED))
TB_INIT_RUN  = $(if $(INIT_SEED),+init_seed=$(INIT_SEED))
TB_RTL      := $(wildcard rtl/*.sv rtl/*.f rtl/macros/*.sv)

# Every generated file is compiled on its own, because the compiler takes far longer on the
# concatenated groups that a small -j would give.
TB_VFLAGS   := --cc --exe --build -j $(JOBS) --output-groups 64 --top-module bzm_top \
               --assert -x-assign unique -x-initial unique -Wno-fatal -Wno-lint -Wno-style \
               -CFLAGS "-O2 -std=c++17 -I$(abspath $(TB_DIR)) -I$(abspath include)" \
               -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"

TB_BIN      := $(TB_OUT)/vl/Vbzm_top
TB_COV_BIN  := $(TB_OUT)/cov/Vbzm_top
TB_SIM_BIN  := $(TB_OUT)/sim/Vbzm_top
TB_COV_VLT  := $(TB_DIR)/coverage.vlt
TB_COV_MIN  := 90
TB_POINTS   := dv/tests/cases/cover_points.list

.PHONY: tb-build tb-build-cov tb-build-sim tb-test tb-coverage coverage uc1 uc4 uc5

tb-build: $(TB_BIN)
tb-build-cov: $(TB_COV_BIN)
tb-build-sim: $(TB_SIM_BIN)

$(TB_BIN): $(TB_SRCS) $(TB_HDRS) $(TB_RTL) $(RTL_SIM_F)
	@mkdir -p $(TB_OUT)/vl
	$(VERILATOR) $(TB_VFLAGS) --Mdir $(TB_OUT)/vl -F $(RTL_SIM_F) $(abspath $(TB_SRCS)) > $(TB_OUT)/vl/build.log 2>&1 \
	  || (tail -40 $(TB_OUT)/vl/build.log; exit 1)

$(TB_COV_BIN): $(TB_SRCS) $(TB_HDRS) $(TB_RTL) $(RTL_SIM_F) $(TB_COV_VLT)
	@mkdir -p $(TB_OUT)/cov
	$(VERILATOR) $(TB_VFLAGS) --coverage-line --coverage-user --Mdir $(TB_OUT)/cov $(TB_COV_VLT) -F $(RTL_SIM_F) $(abspath $(TB_SRCS)) > $(TB_OUT)/cov/build.log 2>&1 \
	  || (tail -40 $(TB_OUT)/cov/build.log; exit 1)

$(TB_SIM_BIN): $(TB_SRCS) $(TB_HDRS) $(TB_RTL) $(RTL_SIM_F)
	@mkdir -p $(TB_OUT)/sim
	$(SIM_VERILATE) $(TB_VFLAGS) --Mdir $(TB_OUT)/sim -F $(RTL_SIM_F) $(abspath $(TB_SRCS)) > $(TB_OUT)/sim/build.log 2>&1 \
	  || (tail -40 $(TB_OUT)/sim/build.log; exit 1)

# The regression list flags the tests that run on the simulator build.
tb-test: $(TB_BIN) $(TB_SIM_BIN)
	bash $(TB_DIR)/run_tests.sh --bin $(TB_BIN) --sim-bin $(TB_SIM_BIN) --list $(TB_LIST) \
	  --known $(TB_KNOWN) --logs $(TB_OUT)/logs -j $(JOBS) $(TB_INIT_BASE)

tb-coverage: $(TB_COV_BIN)
	bash $(TB_DIR)/run_tests.sh --bin $(TB_COV_BIN) --list $(TB_LIST) --known $(TB_KNOWN) \
	  --logs $(TB_OUT)/cov-logs --coverage $(TB_OUT)/cov-data --no-sim -j $(JOBS) $(TB_INIT_BASE)

# Line and branch coverage of rtl/ over the regression list, and the count of every cover point
# of the test plan. The macro models in rtl/macros/ and the C++ testbench carry no line points
# (see coverage.vlt).
coverage: $(TB_COV_BIN)
	rm -rf $(TB_OUT)/cov-data
	bash $(TB_DIR)/run_tests.sh --bin $(TB_COV_BIN) --list $(TB_LIST) --known $(TB_KNOWN) \
	  --logs $(TB_OUT)/cov-logs --coverage $(TB_OUT)/cov-data --no-sim -j $(JOBS) $(TB_INIT_BASE)
	bash $(TB_DIR)/coverage.sh $(TB_OUT)/cov-data $(BUILD)/coverage $(TB_COV_MIN) $(TB_POINTS) $(TB_KNOWN)

uc1: $(TB_BIN)
	$(TB_BIN) +test=uc1_stream_bw +seed=1 +cycles=400000 $(TB_INIT_RUN)

# Both loads run on every seed before the target fails, so one call gives the worst deviation of each.
uc4: $(TB_BIN)
	@status=0; for test in uc4_fairness uc4_fairness_all_groups; do \
	  for seed in 1 2 3 4 5; do \
	    $(TB_BIN) +test=$$test +seed=$$seed +cycles=60000 $(TB_INIT_RUN) || status=1; \
	  done; \
	done; exit $$status

uc5: $(TB_BIN)
	$(TB_BIN) +test=uc5_hit_rate +seed=1 +cycles=200000 $(TB_INIT_RUN)
