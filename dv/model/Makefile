# =============================================================================
# Makefile : reference model library, self-test and WBA study
# =============================================================================

MODEL_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT      := $(abspath $(MODEL_DIR)/../..)
BUILD     ?= $(ROOT)/build/model

CXX      ?= g++
CXXFLAGS ?= -O2 -g -std=c++17 -Wall -Wextra -pthread
AR       ?= ar

# ---- Sources -------------------------------------------------------------------------
MODEL_SOURCES := lx_core.cpp lx_links.cpp lx_regs.cpp lx_model.cpp
MODEL_HEADERS := $(MODEL_DIR)/lx_model.h $(MODEL_DIR)/lx_model_impl.h
MODEL_OBJECTS := $(addprefix $(BUILD)/,$(MODEL_SOURCES:.cpp=.o))
MODEL_LIBRARY := $(BUILD)/liblx_model.a

.PHONY: all lib test study study-speedup clean

all: lib $(BUILD)/lx_model_test $(BUILD)/wba_study

lib: $(MODEL_LIBRARY)

$(BUILD):
	mkdir -p $@

$(BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_HEADERS) | $(BUILD)
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) -c $< -o $@

$(MODEL_LIBRARY): $(MODEL_OBJECTS)
	$(AR) rcs $@ $^

# ---- Programs ------------------------------------------------------------------------
$(BUILD)/lx_model_test: $(MODEL_DIR)/tests/lx_model_test.cpp $(MODEL_LIBRARY) $(MODEL_HEADERS)
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) $< $(MODEL_LIBRARY) -o $@

$(BUILD)/wba_study: $(MODEL_DIR)/wba_study.cpp $(MODEL_LIBRARY) $(MODEL_HEADERS)
	$(CXX) $(CXXFLAGS) -I$(MODEL_DIR) $< $(MODEL_LIBRARY) -o $@

test: $(BUILD)/lx_model_test
	$(BUILD)/lx_model_test

study: $(BUILD)/wba_study
	$(BUILD)/wba_study

study-speedup: $(BUILD)/wba_study
	$(BUILD)/wba_study --speedup 1

clean:
	rm -rf $(BUILD)
