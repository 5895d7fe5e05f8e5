# Self-test of the compressor packet decoder (alone: make -f dv/cmp/decoder/decoder.mk decoder-selftest)

DECODER_OUT ?= build/decoder
DECODER_CXX ?= g++
DECODER_SOURCES := dv/cmp/decoder/decoder.cpp
DECODER_HEADERS := dv/cmp/decoder/decoder.h

.PHONY: decoder-selftest

$(DECODER_OUT)/decoder_selftest: $(DECODER_SOURCES) $(DECODER_HEADERS) dv/cmp/decoder/decoder_selftest.cpp
	@mkdir -p $(@D)
	$(DECODER_CXX) -std=c++17 -O2 -Wall -Wextra -o $@ $(DECODER_SOURCES) dv/cmp/decoder/decoder_selftest.cpp

decoder-selftest: $(DECODER_OUT)/decoder_selftest
	$(DECODER_OUT)/decoder_selftest

# Hook into the top Makefile's test runner
TOP_TESTS += decoder_selftest
TOP_TEST_DEPS += $(DECODER_OUT)/decoder_selftest
TOP_TEST_CMD_decoder_selftest := $(DECODER_OUT)/decoder_selftest
