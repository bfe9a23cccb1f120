# enna-ec build and test entry points
include tools/tools.mk

PYTHON   ?= python3
TOP      ?= en_top
TOP_F    ?= rtl/en_top.f
JOBS     ?= $(shell nproc)

.PHONY: all lint test elab ratio perf formal mutants mutants-draw matrix synth coverage pnr pnr-report eqcheck gate clean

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

# layout unit by unit; UNIT picks some of them
UNIT ?= $(PNR_UNITS)

pnr:
	@failed=""; \
	for unit in $(UNIT); do \
	  echo "pnr $$unit"; \
	  { $(call PNR_SYNTH,$$unit) && $(call PNR_LAYOUT,$$unit); } || failed="$$failed $$unit"; \
	done; \
	$(PYTHON) scripts/pnr_report.py $(UNIT) || failed="$$failed report"; \
	if [ -n "$$failed" ]; then echo "pnr failed:$$failed"; exit 1; fi

pnr-report:
	$(PYTHON) scripts/pnr_report.py $(UNIT)

# routed netlists against their RTL, unit by unit
eqcheck:
	@failed=""; \
	for unit in $(UNIT); do \
	  { $(call EQ_REF,$$unit) && $(call EQ_CMD,$$unit); } || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "eqcheck failed:$$failed"; exit 1; fi

# synthesized top level: a PUT and a degraded GET of one object, started from unknown state
GATE_NETLIST ?= build/synth/en_top.v
GATE_KNOBS    = $(shell $(PYTHON) scripts/run_tests.py --knobs top_gate_put_get)

gate:
	test -s $(GATE_NETLIST) || $(MAKE) synth
	rm -rf build/gate && mkdir -p build/gate/case
	$(PYTHON) dv/model/get_case.py --case gate_put_get --out build/gate/case
	{ echo +incdir+rtl/include; echo +define+TB_NETLIST; \
	  echo dv/tb/tb_axi_mem.sv; echo dv/tb/tb_top.sv; echo dv/tb/tb_reset_known.sv; \
	  echo $(GATE_NETLIST); cat dv/macros.f; ls $(GATE_CELLS); } > build/gate/files.f
	$(GATE_SIM) > build/gate/sim.log 2>&1; status=$$?; tail -n 5 build/gate/sim.log; \
	test $$status -eq 0 && grep -q "TEST PASSED" build/gate/sim.log \
	  && grep -q "reset check: control outputs known" build/gate/sim.log

clean:
	rm -rf build
