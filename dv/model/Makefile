BUILD ?= $(abspath ../../build/model)
CXX ?= g++
CXXFLAGS ?= -O2 -std=c++17 -Wall -Wextra

SOURCES := hsr_model.cpp hsr_model_errors.cpp test_model.cpp
OBJECTS := $(SOURCES:%.cpp=$(BUILD)/%.o)

.PHONY: all test clean

all: $(BUILD)/test_model

test: $(BUILD)/test_model
	$(BUILD)/test_model

$(BUILD)/test_model: $(OBJECTS)
	$(CXX) $(CXXFLAGS) -o $@ $^

$(BUILD)/%.o: %.cpp hsr_model.h hsr_model_errors.h | $(BUILD)
	$(CXX) $(CXXFLAGS) -c -o $@ $<

$(BUILD):
	mkdir -p $@

clean:
	rm -rf $(BUILD)
