AMO_DIR       := dv/amo
AMO_OUT       := $(BUILD)/amo
AMO_MODEL_SRCS := $(AMO_DIR)/amo_ops.cpp $(AMO_DIR)/amo_board.cpp dv/tb/common.cpp
AMO_CXXFLAGS  := -O2 -std=c++17 -Wall -I$(AMO_DIR) -Idv/tb

.PHONY: amo-model-test

# Reference model and scoreboard alone, without the RTL
$(AMO_OUT)/model_selftest: $(AMO_MODEL_SRCS) $(AMO_DIR)/model_selftest.cpp $(wildcard $(AMO_DIR)/*.h) dv/tb/common.h
	@mkdir -p $(AMO_OUT)
	$(CXX) $(AMO_CXXFLAGS) $(AMO_MODEL_SRCS) $(AMO_DIR)/model_selftest.cpp -o $@

amo-model-test: $(AMO_OUT)/model_selftest
	$(AMO_OUT)/model_selftest
