# Fulmar-VENC C++ reference model.
#   make -C dv/model                  library build/model/libfvm.a
#   make -C dv/model selftest         model self-test (exp-Golomb, emulation prevention,
#                                     tables, Annex B stream decoded by ffmpeg, bit-exact)
# BUILD_DIR (default: the repository's build/ folder) holds every output, under model/.

MODEL_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_DIR  := $(abspath $(MODEL_DIR)/../..)
BUILD_DIR ?= $(REPO_DIR)/build
# A relative BUILD_DIR is taken from the repository root (the top-level Makefile's view).
OUT       := $(abspath $(if $(filter /%,$(BUILD_DIR)),$(BUILD_DIR),$(REPO_DIR)/$(BUILD_DIR)))/model

CXX      ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -Werror
CPPFLAGS += -I$(MODEL_DIR)/include
AR       ?= ar

SRCS := $(wildcard $(MODEL_DIR)/src/fvm_*.cpp)
OBJS := $(patsubst $(MODEL_DIR)/src/%.cpp,$(OUT)/obj/%.o,$(SRCS))
HDRS := $(wildcard $(MODEL_DIR)/include/fvm_*.h)
LIB  := $(OUT)/libfvm.a

SELFTEST_BIN := $(OUT)/fvm_selftest

.PHONY: all lib selftest clean

all: lib
lib: $(LIB)

# Position-independent objects, so that the DPI-C shared object can link the same library.
$(OUT)/obj/%.o: $(MODEL_DIR)/src/%.cpp $(HDRS) $(MODEL_DIR)/Makefile
	@mkdir -p $(dir $@)
	$(CXX) $(CPPFLAGS) $(CXXFLAGS) -fPIC -c $< -o $@

$(LIB): $(OBJS)
	@mkdir -p $(dir $@)
	rm -f $@
	$(AR) rcs $@ $^

$(SELFTEST_BIN): $(MODEL_DIR)/test/fvm_selftest.cpp $(LIB) $(HDRS)
	$(CXX) $(CPPFLAGS) $(CXXFLAGS) $< $(LIB) -o $@

# Runs in its own work folder; exits non-zero on any mismatch or when ffmpeg is missing.
selftest: $(SELFTEST_BIN)
	@mkdir -p $(OUT)/selftest
	cd $(OUT)/selftest && $(SELFTEST_BIN)

clean:
	rm -rf $(OUT)
