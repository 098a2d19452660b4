# Caen-IME reference model self-test

BUILD_DIR ?= ../../build/model
CC ?= gcc
CFLAGS ?= -std=c99 -O2 -Wall -Wextra -Werror
LDLIBS = -lcrypto
VLTSTD ?= $(shell verilator --getenv VERILATOR_ROOT)/include/vltstd

MODEL_SOURCES = cie_model.c cie_regs.c cie_ctr.c cie_crypto.c cie_nonce.c
HEADERS = cie_model.h cie_regs.h cie_ctr.h cie_crypto.h

.PHONY: all test vectors clean

all: test

$(BUILD_DIR):
	mkdir -p $@

$(BUILD_DIR)/cie_model_test: test/cie_model_test.c $(MODEL_SOURCES) $(HEADERS) | $(BUILD_DIR)
	$(CC) $(CFLAGS) -I. -o $@ test/cie_model_test.c $(MODEL_SOURCES) $(LDLIBS)

$(BUILD_DIR)/cie_crypto_test: test/cie_crypto_test.c cie_crypto.c cie_nonce.c cie_crypto.h | $(BUILD_DIR)
	$(CC) $(CFLAGS) -I. -o $@ test/cie_crypto_test.c cie_crypto.c cie_nonce.c $(LDLIBS)

$(BUILD_DIR)/cie_vectors: test/cie_vectors.c cie_crypto.c cie_ctr.c cie_crypto.h cie_ctr.h | $(BUILD_DIR)
	$(CC) $(CFLAGS) -I. -o $@ test/cie_vectors.c cie_crypto.c cie_ctr.c $(LDLIBS)

$(BUILD_DIR)/cie_ctr_test: test/cie_ctr_test.c $(MODEL_SOURCES) $(HEADERS) | $(BUILD_DIR)
	$(CC) $(CFLAGS) -I. -o $@ test/cie_ctr_test.c $(MODEL_SOURCES) $(LDLIBS)

$(BUILD_DIR)/cie_ctr_model_test: test/cie_ctr_model_test.c $(MODEL_SOURCES) $(HEADERS) | $(BUILD_DIR)
	$(CC) $(CFLAGS) -I. -o $@ test/cie_ctr_model_test.c $(MODEL_SOURCES) $(LDLIBS)

# the model is also compiled as C++ by Verilator
$(BUILD_DIR)/cxx.stamp: $(MODEL_SOURCES) cie_model_dpi.c $(HEADERS) | $(BUILD_DIR)
	g++ -x c++ -fsyntax-only -Wall -Wextra -Werror -I. -I$(VLTSTD) $(MODEL_SOURCES) cie_model_dpi.c
	touch $@

test: $(BUILD_DIR)/cie_model_test $(BUILD_DIR)/cie_crypto_test $(BUILD_DIR)/cie_ctr_test \
      $(BUILD_DIR)/cie_ctr_model_test $(BUILD_DIR)/cxx.stamp
	$(BUILD_DIR)/cie_crypto_test
	$(BUILD_DIR)/cie_ctr_test
	$(BUILD_DIR)/cie_model_test
	$(BUILD_DIR)/cie_ctr_model_test

# regenerate the sample vectors and check them with Python's cryptography package
VECTORS = ../tests/cases/crypto_vectors.txt
VENV = $(BUILD_DIR)/venv

$(VENV)/bin/python: | $(BUILD_DIR)
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet cryptography

vectors: $(BUILD_DIR)/cie_vectors $(VENV)/bin/python
	$(BUILD_DIR)/cie_vectors > $(BUILD_DIR)/crypto_vectors.txt
	diff $(VECTORS) $(BUILD_DIR)/crypto_vectors.txt
	$(VENV)/bin/python vectors.py $(VECTORS)

clean:
	rm -rf $(BUILD_DIR)
