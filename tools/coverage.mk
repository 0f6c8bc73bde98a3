# Coverage data of the Verilator runs (verilator_coverage)

VERILATOR_COVERAGE ?= verilator_coverage

# Fail unless the reader is installed
define cov_need_reader
command -v $(VERILATOR_COVERAGE) > /dev/null || { echo "coverage: $(VERILATOR_COVERAGE) is not installed"; exit 1; }
endef

# Data file that a run with COVERAGE=1 leaves in its build folder
cov_data = $(1)/coverage.dat

# Merge the data of every run into one lcov file. Instances of one module
# and runs of one file add up line by line.
# $(call cov_merge_info,LCOV_OUT,DATA_FILES,LOG)
define cov_merge_info
$(VERILATOR_COVERAGE) -write-info $(1) $(2) > $(3) 2>&1 || { cat $(3); echo "coverage: the data could not be merged, see $(3)"; exit 1; }; \
test -s $(1) || { echo "coverage: the merge wrote no data, see $(3)"; exit 1; }
endef
