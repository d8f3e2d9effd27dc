# -----------------------------------------------------------------------------
# Makefile : build of the reference model
# -----------------------------------------------------------------------------

ROOT      := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD_DIR ?= build

# BUILD_DIR is the repository's build folder, given from the repository root
MODEL_DIR := $(if $(filter /%,$(BUILD_DIR)),$(BUILD_DIR),$(ROOT)/$(BUILD_DIR))/model

CXX       ?= g++
CXXFLAGS  ?= -O2 -std=c++17 -Wall -Wextra
SOURCES   := $(wildcard $(ROOT)/dv/model/*.cpp)
HEADERS   := $(wildcard $(ROOT)/dv/model/*.h)
OBJECTS   := $(patsubst $(ROOT)/dv/model/%.cpp,$(MODEL_DIR)/%.o,$(SOURCES))

.PHONY: all clean check

all: $(MODEL_DIR)/mvd_model

$(MODEL_DIR)/mvd_model: $(OBJECTS)
	$(CXX) $(CXXFLAGS) -o $@ $^

$(MODEL_DIR)/%.o: $(ROOT)/dv/model/%.cpp $(HEADERS) | $(MODEL_DIR)
	$(CXX) $(CXXFLAGS) -c -o $@ $<

$(MODEL_DIR):
	mkdir -p $@

check: $(MODEL_DIR)/mvd_model
	python3 $(ROOT)/dv/model/check_numeric.py --model $(MODEL_DIR)/mvd_model
	python3 $(ROOT)/dv/model/check_mmrf.py --model $(MODEL_DIR)/mvd_model
	python3 $(ROOT)/dv/model/check_rules.py --model $(MODEL_DIR)/mvd_model

clean:
	rm -rf $(MODEL_DIR)/*.o $(MODEL_DIR)/mvd_model
