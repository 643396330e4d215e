# ============================================================================
# model.mk
# Reference model build, tests and error-rate runs
# ============================================================================

MODEL_DIR      := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_BUILD    ?= build/model
MODEL_CXX      ?= g++
MODEL_CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra -pthread
MODEL_PKG      ?= rtl/zf_pkg.sv
MODEL_PYTHON   ?= python3

# ============================================================================
# Sources
# ============================================================================

MODEL_LIB_NAMES := zf_code zf_map zf_frame zf_block zf_rx zf_tx
MODEL_LIB_SRCS  := $(addprefix $(MODEL_DIR)/,$(addsuffix .cpp,$(MODEL_LIB_NAMES)))
MODEL_HDRS      := $(wildcard $(MODEL_DIR)/*.h)

# Sources that a simulator compiles with the DPI imports
MODEL_DPI_SRCS  := $(MODEL_LIB_SRCS) $(MODEL_DIR)/zf_model_codec.cpp $(MODEL_DIR)/zf_model_chain.cpp
MODEL_DPI_SVH   := $(MODEL_DIR)/zf_model_dpi.svh

MODEL_OBJS      := $(addprefix $(MODEL_BUILD)/,$(addsuffix .o,$(MODEL_LIB_NAMES) zf_model_codec zf_model_chain))

# Files that the model tests and the galois check read, for their results
MODEL_TEST_INPUTS   := $(MODEL_DPI_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/tests/zf_model_test.cpp $(MODEL_PKG)
MODEL_GALOIS_INPUTS := $(MODEL_DPI_SRCS) $(MODEL_HDRS) $(MODEL_DIR)/tools/zf_codec_cli.cpp \
                       $(MODEL_DIR)/check_galois.py $(MODEL_PKG)

# ============================================================================
# Error-rate settings
# ============================================================================

MODEL_P         ?= 3.83e-3
MODEL_BLOCKS    ?= 16345
MODEL_P_HIGH    ?= 4.96e-3
MODEL_BLOCKS_HIGH ?= 16345
MODEL_THREADS   ?= 2
MODEL_SEED      ?= 1
MODEL_BER_ARGS  ?=
MODEL_SWEEP     ?= 5.2:5.8:0.1
MODEL_SWEEP_BLOCKS ?= 2000

# Group budgets follow the package unless given
MODEL_GROUP_IN  ?= $(shell sed -n 's/^ *localparam int GROUP_BUDGET_IN *= *\([0-9]*\).*/\1/p' $(MODEL_PKG))
MODEL_GROUP_OUT ?= $(shell sed -n 's/^ *localparam int GROUP_BUDGET_OUT *= *\([0-9]*\).*/\1/p' $(MODEL_PKG))

# Chien candidate rules: ITERATIONS:DEGREE, 1 to turn on, tests per half
MODEL_OUTER_LIMIT    ?=
MODEL_SKIP_UNCHANGED ?=
MODEL_SPLIT_TESTS    ?=

MODEL_RULE_ARGS := $(if $(MODEL_GROUP_IN),--group-in $(MODEL_GROUP_IN)) \
                   $(if $(MODEL_GROUP_OUT),--group-out $(MODEL_GROUP_OUT)) \
                   $(if $(MODEL_OUTER_LIMIT),--outer-limit $(MODEL_OUTER_LIMIT)) \
                   $(if $(filter 1,$(MODEL_SKIP_UNCHANGED)),--skip-unchanged) \
                   $(if $(MODEL_SPLIT_TESTS),--split-tests $(MODEL_SPLIT_TESTS))

# ============================================================================
# Build
# ============================================================================

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/tests/%.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/tools/%.cpp $(MODEL_HDRS)
	@mkdir -p $(MODEL_BUILD)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(MODEL_BUILD)/libzf_model.a: $(MODEL_OBJS)
	rm -f $@.tmp
	ar rcs $@.tmp $^
	mv -f $@.tmp $@

$(MODEL_BUILD)/zf_model_test: $(MODEL_BUILD)/zf_model_test.o $(MODEL_BUILD)/libzf_model.a
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

$(MODEL_BUILD)/zf_ber: $(MODEL_BUILD)/zf_ber.o $(MODEL_BUILD)/libzf_model.a
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

$(MODEL_BUILD)/zf_codec_cli: $(MODEL_BUILD)/zf_codec_cli.o $(MODEL_BUILD)/libzf_model.a
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $^ -o $@

# ============================================================================
# Targets
# ============================================================================

.PHONY: model-test model-galois model-dpi ber ber-sweep

model-test: $(MODEL_BUILD)/zf_model_test
	$(MODEL_BUILD)/zf_model_test --package $(MODEL_PKG)

model-galois: $(MODEL_BUILD)/zf_codec_cli
	$(MODEL_PYTHON) $(MODEL_DIR)/check_galois.py --cli $(MODEL_BUILD)/zf_codec_cli --package $(MODEL_PKG)

# DPI-C loopback through the imports, open simulator
model-dpi:
	verilator --binary --timing --assert -Wno-fatal -I$(MODEL_DIR) --Mdir $(MODEL_BUILD)/dpi \
	  --top-module tb_zf_model_dpi $(MODEL_DIR)/tests/tb_zf_model_dpi.sv $(abspath $(MODEL_DPI_SRCS)) \
	  -CFLAGS "-std=c++17 -O2" > $(MODEL_BUILD)/dpi.log
	$(MODEL_BUILD)/dpi/Vtb_zf_model_dpi | tee $(MODEL_BUILD)/dpi_run.log
	grep -q "^PASS tb_zf_model_dpi" $(MODEL_BUILD)/dpi_run.log

ber: $(MODEL_BUILD)/zf_ber
	$(MODEL_BUILD)/zf_ber --p $(MODEL_P) --blocks $(MODEL_BLOCKS) \
	  $(if $(MODEL_P_HIGH),--report-p $(MODEL_P_HIGH) --report-blocks $(MODEL_BLOCKS_HIGH)) \
	  --threads $(MODEL_THREADS) --seed $(MODEL_SEED) $(MODEL_RULE_ARGS) $(MODEL_BER_ARGS)

ber-sweep: $(MODEL_BUILD)/zf_ber
	$(MODEL_BUILD)/zf_ber --sweep $(MODEL_SWEEP) --blocks $(MODEL_SWEEP_BLOCKS) --threads $(MODEL_THREADS) \
	  --seed $(MODEL_SEED) $(MODEL_RULE_ARGS) $(MODEL_BER_ARGS)
