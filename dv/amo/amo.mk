AMO_DIR       := dv/amo
AMO_OUT       := $(BUILD)/amo
AMO_MODEL_SRCS := $(AMO_DIR)/amo_ops.cpp $(AMO_DIR)/amo_board.cpp $(AMO_DIR)/far_mem.cpp $(AMO_DIR)/slice_port.cpp \
                  dv/tb/common.cpp
AMO_SELFTESTS  := $(AMO_DIR)/model_selftest.cpp $(AMO_DIR)/port_selftest.cpp
AMO_CXXFLAGS  := -O2 -std=c++17 -Wall -I$(AMO_DIR) -Idv/tb

.PHONY: amo-test amo-model-test

# The unit's tests add to amo-test.
amo-test: amo-model-test amo-tb-test amo-slice-test

# Reference model, scoreboard, AXI memory and slice model alone, without the RTL
$(AMO_OUT)/model_selftest $(AMO_OUT)/port_selftest: $(AMO_OUT)/%: $(AMO_DIR)/%.cpp $(AMO_MODEL_SRCS) $(wildcard $(AMO_DIR)/*.h) dv/tb/common.h
	@mkdir -p $(AMO_OUT)
	$(CXX) $(AMO_CXXFLAGS) $(AMO_MODEL_SRCS) $< -o $@

amo-model-test: $(AMO_OUT)/model_selftest $(AMO_OUT)/port_selftest
	$(AMO_OUT)/model_selftest
	$(AMO_OUT)/port_selftest

# TESTBENCH OF THE UNIT ALONE
AMO_TB_SRCS   := $(filter-out $(AMO_SELFTESTS),$(wildcard $(AMO_DIR)/*.cpp)) dv/tb/common.cpp
AMO_TB_HDRS   := $(wildcard $(AMO_DIR)/*.h) dv/tb/common.h include/bzm_amo_regs.h
AMO_TB_OUT    := $(AMO_OUT)/tb
AMO_TB_BIN    := $(AMO_TB_OUT)/vl/Vbzm_amo_top
AMO_TB_SIM_F  ?= rtl/amo/bzm_amo_sim.f
AMO_TB_LIST   ?= $(AMO_DIR)/tests.list
AMO_TB_RTL    := $(wildcard rtl/amo/*.sv rtl/amo/*.f) rtl/bzm_region_table.sv
AMO_TB_VFLAGS := --cc --exe --build -j $(JOBS) --output-groups 32 --top-module bzm_amo_top \
                 --assert -x-assign unique -x-initial unique -Wno-fatal -Wno-lint -Wno-style \
                 -CFLAGS "-O2 -std=c++17 -I$(abspath $(AMO_DIR)) -I$(abspath dv/tb) -I$(abspath include)" \
                 -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O0 OPT_GLOBAL=-O2"
AMO_TB_RUN     = $(AMO_TB_BIN) +seed=1 $(if $(INIT_SEED),+init_seed=$(INIT_SEED))

AMO_TB_SIM_BIN := $(AMO_TB_OUT)/sim/Vbzm_amo_top
AMO_TB_COV_BIN := $(AMO_TB_OUT)/cov/Vbzm_amo_top

.PHONY: amo-tb-build amo-tb-test amo-coverage amo-targets amo-target-pass amo-target-hot-reduce amo-target-hot-atomic \
        amo-target-f32 amo-target-far amo-target-latency

amo-tb-build: $(AMO_TB_BIN)

$(AMO_TB_BIN): $(AMO_TB_SRCS) $(AMO_TB_HDRS) $(AMO_TB_RTL)
	@mkdir -p $(AMO_TB_OUT)/vl
	$(VERILATOR) $(AMO_TB_VFLAGS) --Mdir $(AMO_TB_OUT)/vl -F $(AMO_TB_SIM_F) $(abspath $(AMO_TB_SRCS)) \
	  > $(AMO_TB_OUT)/vl/build.log 2>&1 || (tail -40 $(AMO_TB_OUT)/vl/build.log; exit 1)

$(AMO_TB_SIM_BIN): $(AMO_TB_SRCS) $(AMO_TB_HDRS) $(AMO_TB_RTL)
	@mkdir -p $(AMO_TB_OUT)/sim
	$(SIM_VERILATE) $(AMO_TB_VFLAGS) --Mdir $(AMO_TB_OUT)/sim -F $(AMO_TB_SIM_F) $(abspath $(AMO_TB_SRCS)) \
	  > $(AMO_TB_OUT)/sim/build.log 2>&1 || (tail -40 $(AMO_TB_OUT)/sim/build.log; exit 1)

$(AMO_TB_COV_BIN): $(AMO_TB_SRCS) $(AMO_TB_HDRS) $(AMO_TB_RTL)
	@mkdir -p $(AMO_TB_OUT)/cov
	$(VERILATOR) $(AMO_TB_VFLAGS) --coverage-line --coverage-user --Mdir $(AMO_TB_OUT)/cov $(TB_COV_VLT) \
	  -F $(AMO_TB_SIM_F) $(abspath $(AMO_TB_SRCS)) > $(AMO_TB_OUT)/cov/build.log 2>&1 \
	  || (tail -40 $(AMO_TB_OUT)/cov/build.log; exit 1)

# The list flags the tests that also run on the simulator build.
amo-tb-test: $(AMO_TB_BIN) $(AMO_TB_SIM_BIN)
	bash dv/tb/run_tests.sh --bin $(AMO_TB_BIN) --sim-bin $(AMO_TB_SIM_BIN) --list $(AMO_TB_LIST) \
	  --known $(AMO_DIR)/known_issues.list --logs $(AMO_TB_OUT)/logs -j $(JOBS) \
	  $(if $(INIT_SEED),--init-seed $(INIT_SEED))

# Line and branch coverage of the unit's RTL over its list, against the specification's limit of 90%.
amo-coverage: $(AMO_TB_COV_BIN)
	rm -rf $(AMO_TB_OUT)/cov-data
	bash dv/tb/run_tests.sh --bin $(AMO_TB_COV_BIN) --list $(AMO_TB_LIST) --known $(AMO_DIR)/known_issues.list \
	  --logs $(AMO_TB_OUT)/cov-logs --coverage $(AMO_TB_OUT)/cov-data --no-sim -j $(JOBS) \
	  $(if $(INIT_SEED),--init-seed $(INIT_SEED))
	bash dv/tb/coverage.sh $(AMO_TB_OUT)/cov-data $(BUILD)/amo/coverage $(TB_COV_MIN)

# Each target prints its figure and fails below it.
amo-targets: amo-target-pass amo-target-hot-reduce amo-target-hot-atomic amo-target-f32 amo-target-far \
             amo-target-latency

amo-target-pass: $(AMO_TB_BIN)
	$(AMO_TB_RUN) +test=amo_target_pass_through +cycles=60000

amo-target-hot-reduce: $(AMO_TB_BIN)
	$(AMO_TB_RUN) +test=amo_target_hot_reduce +cycles=200000

amo-target-hot-atomic: $(AMO_TB_BIN)
	$(AMO_TB_RUN) +test=amo_target_hot_atomic +cycles=60000

amo-target-f32: $(AMO_TB_BIN)
	$(AMO_TB_RUN) +test=amo_target_f32_word +cycles=60000
	$(AMO_TB_RUN) +test=amo_target_f32_chunks +cycles=60000

amo-target-far: $(AMO_TB_BIN)
	$(AMO_TB_RUN) +test=amo_target_far +cycles=200000

amo-target-latency: $(AMO_TB_BIN)
	$(AMO_TB_RUN) +test=amo_target_local_latency +cycles=60000

# TESTBENCH IN FRONT OF THE SLICE
# The slice's file list, then the unit's own files (its list also names the slice's package).
AMO_SLICE_OUT   := $(AMO_OUT)/tb-slice
AMO_SLICE_BIN   := $(AMO_SLICE_OUT)/vl/Vbzm_amo_slice_tb
AMO_SLICE_LIST  ?= $(AMO_DIR)/tests_slice.list
AMO_UNIT_FILES   = $(addprefix rtl/amo/,$(filter-out ../%,$(shell cat rtl/amo/bzm_amo_files.f 2>/dev/null)))
AMO_SLICE_VFLAGS = $(subst --top-module bzm_amo_top,--top-module bzm_amo_slice_tb,$(AMO_TB_VFLAGS)) -CFLAGS -DAMO_WITH_SLICE

.PHONY: amo-slice-build amo-slice-test

amo-slice-build: $(AMO_SLICE_BIN)

$(AMO_SLICE_BIN): $(AMO_TB_SRCS) $(AMO_TB_HDRS) $(AMO_TB_RTL) $(TB_RTL) $(AMO_DIR)/bzm_amo_slice_tb.sv
	@mkdir -p $(AMO_SLICE_OUT)/vl
	$(VERILATOR) $(AMO_SLICE_VFLAGS) --Mdir $(AMO_SLICE_OUT)/vl -F $(RTL_SIM_F) $(AMO_UNIT_FILES) \
	  $(AMO_DIR)/bzm_amo_slice_tb.sv $(abspath $(AMO_TB_SRCS)) > $(AMO_SLICE_OUT)/vl/build.log 2>&1 \
	  || (tail -40 $(AMO_SLICE_OUT)/vl/build.log; exit 1)

amo-slice-test: $(AMO_SLICE_BIN)
	bash dv/tb/run_tests.sh --bin $(AMO_SLICE_BIN) --list $(AMO_SLICE_LIST) --known $(AMO_DIR)/known_issues.list \
	  --logs $(AMO_SLICE_OUT)/logs --no-sim -j $(JOBS) $(if $(INIT_SEED),--init-seed $(INIT_SEED))
