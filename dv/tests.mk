# each bench folder lists its own tests in tests.mk as: bench folder under dv, test name, optional plusargs separated by commas
UNIT_TESTS :=
TOP_TESTS :=

include $(sort $(wildcard $(ROOT)/dv/unit/*/tests.mk))
-include $(ROOT)/dv/top/tests.mk
-include $(ROOT)/dv/top_twr/tests.mk

# the top-level benches run longest, so they start first
TESTS = $(TOP_TESTS) $(UNIT_TESTS)
