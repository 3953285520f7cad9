# Guarantees of the adaptation loops on the bit-exact model: the equalizer's error energy
# against the least-squares minimum, and the predictor jitter against the LMS steady state

ADAPT_BOUNDS_TOOL := $(BUILD)/model/bin/adapt_bounds

define adapt_bounds_test
TESTS += $(1)
.PHONY: build-$(1) run-$(1) test-$(1)
build-$(1): $(ADAPT_BOUNDS_TOOL)
run-$(1):
	@set -e; for steps in $(3); do $(ADAPT_BOUNDS_TOOL) $(2) $$$$(echo $$$$steps | tr : ' '); done
	@echo "$(1): PASS"
test-$(1): build-$(1)
	@$(MAKE) --no-print-directory run-$(1)
endef

# Steps of the unit tests and of the round-trip adaptation cases
$(eval $(call adapt_bounds_test,eq_lms_energy,eq,13 9))
$(eval $(call adapt_bounds_test,eq_lms_joint_energy,joint,13:12 9:9))
$(eval $(call adapt_bounds_test,det_adapt_jitter,det,13 10))
