# Reference model and synthesizer library, and the model self-test
REPO ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
BUILD ?= $(REPO)/build/model
CXX ?= g++
CXXFLAGS ?= -std=c++17 -O2 -Wall -Wextra

SOURCES := $(wildcard $(REPO)/dv/model/*.cpp) $(wildcard $(REPO)/dv/synth/*.cpp)
OBJECTS := $(patsubst $(REPO)/dv/%.cpp,$(BUILD)/%.o,$(SOURCES))
INCLUDES := -I$(REPO)/dv/model -I$(REPO)/dv/synth

.PHONY: all test clean
all: $(BUILD)/libmsl_model.a $(BUILD)/model_test $(BUILD)/loops_test $(BUILD)/data_test $(BUILD)/acq_model_test \
     $(BUILD)/power_test

$(BUILD)/%.o: $(REPO)/dv/%.cpp $(wildcard $(REPO)/dv/model/*.h) $(wildcard $(REPO)/dv/synth/*.h)
	@mkdir -p $(dir $@)
	$(CXX) $(CXXFLAGS) $(INCLUDES) -c $< -o $@

$(BUILD)/libmsl_model.a: $(OBJECTS)
	rm -f $@
	ar rcs $@ $^

$(BUILD)/model_test: $(REPO)/dv/unit/model/model_test.cpp $(BUILD)/libmsl_model.a
	$(CXX) $(CXXFLAGS) $(INCLUDES) $< $(BUILD)/libmsl_model.a -o $@

$(BUILD)/loops_test: $(REPO)/dv/unit/model/loops_test.cpp $(BUILD)/libmsl_model.a
	$(CXX) $(CXXFLAGS) $(INCLUDES) $< $(BUILD)/libmsl_model.a -o $@

$(BUILD)/data_test: $(REPO)/dv/unit/model/data_test.cpp $(BUILD)/libmsl_model.a
	$(CXX) $(CXXFLAGS) $(INCLUDES) $< $(BUILD)/libmsl_model.a -o $@

$(BUILD)/acq_model_test: $(REPO)/dv/unit/model/acq_model_test.cpp $(BUILD)/libmsl_model.a
	$(CXX) $(CXXFLAGS) $(INCLUDES) $< $(BUILD)/libmsl_model.a -o $@

$(BUILD)/power_test: $(REPO)/dv/unit/model/power_test.cpp $(BUILD)/libmsl_model.a
	$(CXX) $(CXXFLAGS) $(INCLUDES) $< $(BUILD)/libmsl_model.a -o $@

test: $(BUILD)/model_test $(BUILD)/loops_test $(BUILD)/data_test $(BUILD)/acq_model_test $(BUILD)/power_test
	$(BUILD)/model_test
	$(BUILD)/loops_test
	$(BUILD)/data_test
	$(BUILD)/acq_model_test
	$(BUILD)/power_test

clean:
	rm -rf $(BUILD)
