# Reference model library and its self-test

MODEL_BUILD ?= build/model/cpp
MODEL_SRC := $(wildcard dv/model/model_*.cpp)
MODEL_LIB_SRC := $(filter-out dv/model/model_selftest.cpp,$(MODEL_SRC))
MODEL_OBJ := $(patsubst dv/model/%.cpp,$(MODEL_BUILD)/%.o,$(MODEL_LIB_SRC))
MODEL_CXXFLAGS := -std=c++17 -O2 -Wall -Wextra -Werror

.PHONY: model-lib model-selftest model-codec-check

$(MODEL_BUILD)/%.o: dv/model/%.cpp dv/model/dct_model.h dv/model/model_spy.h dv/model/model_codec.h sw/dct_regs.h
	@mkdir -p $(@D)
	g++ $(MODEL_CXXFLAGS) -c $< -o $@

$(MODEL_BUILD)/libdct_model.a: $(MODEL_OBJ)
	ar rcs $@ $^

$(MODEL_BUILD)/model_selftest: dv/model/model_selftest.cpp $(MODEL_BUILD)/libdct_model.a
	g++ $(MODEL_CXXFLAGS) $< $(MODEL_BUILD)/libdct_model.a -o $@

model-lib: $(MODEL_BUILD)/libdct_model.a

model-selftest: $(MODEL_BUILD)/model_selftest
	$(MODEL_BUILD)/model_selftest --dump $(MODEL_BUILD)/codec_vectors.txt

model-codec-check: model-selftest
	python3 dv/py/model_codec_check.py $(MODEL_BUILD)/codec_vectors.txt
