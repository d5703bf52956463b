# Cross-check of the transaction-level model

REF_BUILD := $(BUILD)/ref
REF_CXXFLAGS := -O2 -std=c++17 -Wall -Wextra

.PHONY: cross-check

# A missing package fails the run because the references cannot be computed without it
cross-check:
	@echo "cross_check: checking numpy, ml-dtypes and softfloatpy"
	@python3 -c "import numpy, ml_dtypes, softfloatpy" \
	  || { echo "FAIL: cross_check missing Python package (pip install numpy ml-dtypes softfloatpy)"; exit 1; }
	@mkdir -p $(REF_BUILD)
	@echo "cross_check: building model_cli"
	@g++ $(REF_CXXFLAGS) -Idv/model -o $(REF_BUILD)/model_cli dv/ref/model_cli.cpp dv/model/hgm_model.cpp \
	  || { echo "FAIL: cross_check model_cli does not build"; exit 1; }
	@python3 dv/ref/cross_check.py --cli $(REF_BUILD)/model_cli --cases dv/tests/cases
