# =============================================================================
# coverage.mk : check of the line, branch and cover-point coverage
# =============================================================================
# make test is the coverage run: every model carries line coverage with its
# branch points (COV_FLAGS in the top Makefile), and every run writes its
# data file to COV_DATA, <test>.dat, and for the top-level harness its cover
# points, <test>.cover. A model that a run builds twice writes <test>.<k>.dat
# for its k-th model. Files listed with coverage_off in coverage.vlt carry no
# counters. make coverage merges and checks the data of the last make test
# and builds and runs nothing.

COV_DIR        := dv/coverage
COV_OUT        ?= $(BUILD)/coverage

# Sign-off figures of the requirement, in percent after exclusions
COV_LINE_MIN   := 90
COV_BRANCH_MIN := 90

# The model self-tests contain no RTL. A test of this list that the last
# make test did not run makes the check fail as partial.
COV_TESTS       = $(filter-out model_%,$(TESTS))

.PHONY: coverage

coverage:
	$(if $(COV_FLAGS),,$(error make coverage needs the coverage builds, and COVERAGE is $(COVERAGE)))
	@$(PYTHON) $(COV_DIR)/coverage.py --data $(COV_DATA_ABS) --out $(abspath $(COV_OUT)) \
	    --rtl-root $(RTL_ROOT_ABS) --tests "$(COV_TESTS)" --known dv/known_issues.txt \
	    --exclude $(COV_DIR)/exclusions.txt --config $(COV_DIR)/coverage.vlt \
	    --points $(COV_DIR)/points.txt --points-waived $(COV_DIR)/points_waived.txt \
	    --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN)
