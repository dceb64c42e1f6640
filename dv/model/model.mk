# Reference model library and self-tests

MODEL_DIR := dv/model
MODEL_BUILD ?= $(or $(BUILD),build)/model
MODEL_CXX ?= g++
MODEL_CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra -I$(MODEL_DIR)
MODEL_SRCS := $(wildcard $(MODEL_DIR)/*.cpp)
MODEL_TEST_SRCS := $(wildcard $(MODEL_DIR)/tests/*.cpp)
MODEL_OBJS := $(patsubst $(MODEL_DIR)/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_SRCS))
MODEL_TEST_OBJS := $(patsubst $(MODEL_DIR)/tests/%.cpp,$(MODEL_BUILD)/tests/%.o,$(MODEL_TEST_SRCS))
MODEL_LIB := $(MODEL_BUILD)/libolt_model.a

.PHONY: model_lib model_test

model_lib: $(MODEL_LIB)

$(MODEL_BUILD)/%.o: $(MODEL_DIR)/%.cpp $(MODEL_DIR)/olt_model.h
	@mkdir -p $(dir $@)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_BUILD)/tests/%.o: $(MODEL_DIR)/tests/%.cpp $(MODEL_DIR)/olt_model.h $(MODEL_DIR)/tests/model_test.h
	@mkdir -p $(dir $@)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_LIB): $(MODEL_OBJS)
	@rm -f $@
	ar rcs $@ $^

$(MODEL_BUILD)/model_test: $(MODEL_TEST_OBJS) $(MODEL_LIB)
	$(MODEL_CXX) $(MODEL_CXXFLAGS) $(MODEL_TEST_OBJS) $(MODEL_LIB) -o $@

model_test: $(MODEL_BUILD)/model_test
	$(MODEL_BUILD)/model_test
