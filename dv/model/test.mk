# REFERENCE MODEL THROUGH DPI-C
$(eval $(call BZ_VL_TEST,model_dpi,tb_bz_model_dpi,dv/model/model.f,,))
model_dpi_CSRCS := dv/model/bz_model.c
model_dpi_CFLAGS := -O2

# C AND PYTHON TESTS
# These run through the same harness as the simulations, so the program
# under build/test/<name>/sim is a C binary or a short shell wrapper.
MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=gnu11 -Wall -Wextra -Werror
MODEL_SOURCES := dv/model/bz_model.c dv/model/bz_model.h dv/model/bz_model_dpi.h
MODEL_PYTHON ?= $(if $(wildcard $(BUILD)/venv/bin/python),$(abspath $(BUILD)/venv/bin/python),$(PYTHON))

BZ_TESTS += model_selftest model_onnx

$(BUILD)/test/model_selftest/sim: $(MODEL_SOURCES) dv/model/bz_model_test.c dv/model/test.mk
	@mkdir -p $(@D)
	@rm -f $@
	@if ! $(MODEL_CC) $(MODEL_CFLAGS) -Idv/model dv/model/bz_model.c dv/model/bz_model_test.c \
		-o $@ > $(@D)/build.log 2>&1; then \
		echo "build of model_selftest failed, see $(@D)/build.log"; \
	fi

$(BUILD)/test/model_onnx/sim: $(MODEL_SOURCES) dv/onnx/check_conv.py dv/onnx/gen_shapes.py \
		dv/tests/cases/conv_shapes.json dv/model/test.mk FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if $(MODEL_CC) $(MODEL_CFLAGS) -shared -fPIC dv/model/bz_model.c \
		-o $(@D)/libbz_model.so > $(@D)/build.log 2>&1; then \
		{ echo '#!/usr/bin/env bash'; \
		echo 'set -e'; \
		echo 'cd $(CURDIR)'; \
		echo '$(MODEL_PYTHON) dv/onnx/gen_shapes.py $(abspath $(@D))/conv_shapes.json'; \
		echo 'if ! cmp -s $(abspath $(@D))/conv_shapes.json dv/tests/cases/conv_shapes.json; then'; \
		echo '  echo "FAIL conv_shapes.json differs from the output of its generator"'; \
		echo '  exit 1'; \
		echo 'fi'; \
		echo 'exec $(MODEL_PYTHON) dv/onnx/check_conv.py --model $(abspath $(@D))/libbz_model.so \'; \
		echo '  --cases dv/tests/cases/conv_shapes.json'; } > $@; \
		chmod +x $@; \
	else \
		echo "build of model_onnx failed, see $(@D)/build.log"; \
	fi

$(BUILD)/test/model_selftest.result: $(BUILD)/test/model_selftest/sim FORCE
	@scripts/run_test.sh model_selftest $(BUILD)/test $(BZ_TIMEOUT) +layers=2000

$(BUILD)/test/model_onnx.result: $(BUILD)/test/model_onnx/sim FORCE
	@scripts/run_test.sh model_onnx $(BUILD)/test $(BZ_TIMEOUT)

.PHONY: test-model_selftest test-model_onnx model-cases
test-model_selftest test-model_onnx: test-%: $(BUILD)/test/%.result
	@cat $<
	@grep -q '^PASS' $<

model-cases:
	$(PYTHON) dv/onnx/gen_shapes.py dv/tests/cases/conv_shapes.json
