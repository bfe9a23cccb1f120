# enna-ec build and test entry points
include tools/tools.mk

PYTHON   ?= python3
TOP      ?= en_top
TOP_F    ?= rtl/en_top.f
JOBS     ?= $(shell nproc)

.PHONY: all lint test elab ratio perf formal mutants mutants-draw matrix synth coverage clean

all: lint test elab

lint:
	verilator --lint-only -Wall -Wno-DECLFILENAME -f dv/macros.f -f $(TOP_F) --top-module $(TOP)
	slang -q -f dv/macros.f -f $(TOP_F) --top $(TOP)

test: matrix
	$(CC) -fsyntax-only -Wall -Wextra -Isw dv/sw/regs_check.c
	$(PYTHON) dv/model/selftest.py
	$(PYTHON) scripts/run_tests.py -j $(JOBS)

matrix:
	$(PYTHON) scripts/req_matrix.py --check

elab:
	$(ELAB_CMD)

ratio:
	$(PYTHON) dv/model/ratio.py

perf:
	$(PYTHON) scripts/run_tests.py -j $(JOBS) top_perf

formal:
	$(PYTHON) scripts/run_formal.py

coverage:
	$(PYTHON) scripts/coverage.py -j $(JOBS)

mutants:
	$(PYTHON) scripts/mutants.py run -j $(JOBS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

synth:
	$(SYNTH_CMD)

clean:
	rm -rf build
