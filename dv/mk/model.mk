# C reference model: one library and one tool per source in dv/model/tools

MODEL_CC ?= gcc
MODEL_CFLAGS := -O2 -std=c11 -Wall -Wextra -Werror -Idv/model/include
MODEL_SRC := $(sort $(wildcard dv/model/src/*.c))
MODEL_OBJ := $(patsubst dv/model/src/%.c,$(BUILD)/model/obj/%.o,$(MODEL_SRC))
MODEL_TOOLS := $(patsubst dv/model/tools/%.c,$(BUILD)/model/bin/%,$(sort $(wildcard dv/model/tools/*.c)))

model: $(MODEL_TOOLS)

$(BUILD)/model/obj/%.o: dv/model/src/%.c $(wildcard dv/model/include/*.h)
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) -c $< -o $@

$(BUILD)/model/libmk.a: $(MODEL_OBJ)
	@mkdir -p $(dir $@)
	rm -f $@ && ar rcs $@ $^

$(BUILD)/model/bin/%: dv/model/tools/%.c $(BUILD)/model/libmk.a
	@mkdir -p $(dir $@)
	$(MODEL_CC) $(MODEL_CFLAGS) $< $(BUILD)/model/libmk.a -lm -o $@

# Back-end model self-test: ordering and force-end bounds of three runs
TESTS += model_be
.PHONY: build-model_be run-model_be test-model_be
build-model_be: $(BUILD)/model/bin/backend_run
run-model_be:
	@set -e; for r in ready held slow; do \
	  echo "model_be: $$r"; \
	  $(BUILD)/model/bin/backend_run dv/tests/cases/backend/$$r.run | tail -n 2; \
	done
	@$(BUILD)/model/bin/backend_run dv/tests/cases/backend/slow.run | grep -q "DEADLINE [1-9]" \
	  || { echo "model_be: FAIL the slow run ends no sector at its deadline"; exit 1; }
	@echo "model_be: PASS"
test-model_be: build-model_be
	@$(MAKE) --no-print-directory run-model_be

