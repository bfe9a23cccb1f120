# enna-ec build and test entry points
include tools/tools.mk

PYTHON   ?= python3
TOP      ?= en_top
TOP_F    ?= rtl/en_top.f
# job slots: the CPUs that this make may use (its affinity mask), not the machine's count
JOBS     ?= $(shell nproc)

.PHONY: all lint test elab ratio perf formal mutants mutants-draw matrix synth coverage pnr pnr-report eqcheck gate clean
.PHONY: setup runs test-regs test-selftest

all: lint test elab

# The checks run as one make: every test, coverage run, proof and mutant row is a job of its own,
# so they all share the job slots. With several of test, coverage, formal and mutants asked for at
# once, their jobs start longest first across all of them, by the seconds of
# scripts/seconds.txt (a job not listed there starts first), and each one's report follows once
# every job has ended. A job records its result and exits 0, so that one failure stops nothing;
# the reports fail.
CHECKS := all lint test elab matrix ratio perf coverage formal mutants clean
ifeq ($(filter-out $(CHECKS),$(MAKECMDGOALS)),)
MAKEFLAGS += -j$(JOBS) --output-sync=target
endif

RUN_TESTS  = $(PYTHON) scripts/run_tests.py
RUN_FORMAL = $(PYTHON) scripts/run_formal.py
MUTANTS    = $(PYTHON) scripts/mutants.py
COVERAGE   = $(PYTHON) scripts/coverage.py
COV_OBJ    = build/coverage/obj

# rules of the tests, coverage runs, proofs and mutant rows, written from their lists, so that a
# new tests.txt, test, testbench, proof or row is picked up. Each is written to a file of its own
# process and renamed, so that two makes in one tree do not mix their output. COVERAGE_ALL=1 runs
# every test under coverage instead of the list of dv/coverage.txt, for scripts/coverage.py --choose.
COV_ALL = $(if $(COVERAGE_ALL),--all)
COV_MK  = build/mk/coverage$(if $(COVERAGE_ALL),_all).mk
RULES   = $(addprefix build/mk/,tests.mk formal.mk mutants.mk) $(COV_MK)
SOURCES = $(shell find dv -name tests.txt) $(wildcard formal/*/*.sby) dv/mutants/table.tsv \
          dv/mutants/units.txt dv/coverage.txt scripts/seconds.txt $(wildcard scripts/*.py)
build/mk/tests.mk: $(SOURCES)
	@mkdir -p $(@D) && $(RUN_TESTS) --make > $@.$$$$ && mv $@.$$$$ $@
$(COV_MK): $(SOURCES)
	@mkdir -p $(@D) && $(COVERAGE) --make $(COV_ALL) > $@.$$$$ && mv $@.$$$$ $@
build/mk/formal.mk: $(SOURCES)
	@mkdir -p $(@D) && $(RUN_FORMAL) --make > $@.$$$$ && mv $@.$$$$ $@
build/mk/mutants.mk: $(SOURCES)
	@mkdir -p $(@D) && $(MUTANTS) make > $@.$$$$ && mv $@.$$$$ $@
ifeq ($(filter clean,$(MAKECMDGOALS)),)
-include $(RULES)
endif

FLOWS = $(filter test coverage formal mutants,$(patsubst all,test,$(or $(MAKECMDGOALS),all)))
longest_first = $(foreach job,$(sort $(1)),$(word 2,$(subst :, ,$(job))))
# the preps and builds end before any run starts (each run waits for setup), because make starts
# a job whose prerequisites are not ready only after it has started all others it can
setup: $(call longest_first,$(foreach flow,$(FLOWS),$(TIMED_setup_$(flow))))
runs: setup $(call longest_first,$(foreach flow,$(FLOWS),$(TIMED_$(flow))))

lint:
	verilator --lint-only -Wall -Wno-DECLFILENAME -f dv/macros.f -f $(TOP_F) --top-module $(TOP)
	slang -q -f dv/macros.f -f $(TOP_F) --top $(TOP)

test: matrix test-regs test-selftest runs
	@$(RUN_TESTS) --report

test-regs:
	$(CC) -fsyntax-only -Wall -Wextra -Isw dv/sw/regs_check.c

test-selftest:
	$(PYTHON) dv/model/selftest.py

matrix:
	$(PYTHON) scripts/req_matrix.py --check

elab:
	$(ELAB_CMD)

ratio:
	$(PYTHON) dv/model/ratio.py

PERF_TESTS = $(filter top_perf%,$(TESTS))
perf: $(addprefix test-run/,$(PERF_TESTS))
	@$(RUN_TESTS) --report $(PERF_TESTS)

formal: runs
	@$(RUN_FORMAL) --report

coverage: runs
	@$(COVERAGE) $(COV_ALL)

# coverage builds: each testbench is verilated, then compiled by its own makefile, which shares
# the job slots, and links the run-time library that the first of them compiled for all. make -n
# runs a line that names $(MAKE), so under -n the line only prints what it would build.
DRY_RUN = $(findstring n,$(firstword -$(MAKEFLAGS)))
$(addprefix cov-build/,$(BENCHES)): cov-build/%:
	@$(if $(DRY_RUN),echo "verilate and compile $*", \
	  $(COVERAGE) --verilate $* $(FILES) \
	  && $(MAKE) -C $(COV_OBJ)/$* -f cover.mk > $(COV_OBJ)/$*/compile.log 2>&1; \
	  rm -f $(COV_OBJ)/$*/*.o $(COV_OBJ)/$*/*.gch $(COV_OBJ)/$*/*.a; \
	  test -x $(COV_OBJ)/$*/V$* && echo "built  $*" || echo "FAILED $*: not built (logs in $(COV_OBJ)/$*)")

mutants: runs
	@$(MUTANTS) report

mutants-draw:
	$(MUTANTS) draw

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

# synthesized top level from unknown state: a PUT and a degraded GET of one object, into an LZ4
# tier, an archive tier and an LZ4 tier with LRC(12,2,2); each case runs with the knobs of its
# test top_CASE
GATE_NETLIST ?= build/synth/en_top.v
GATE_CASES    = gate_put_get gate_arc gate_lrc

gate:
	test -s $(GATE_NETLIST) || $(MAKE) synth
	rm -rf build/gate && mkdir -p build/gate
	{ echo +incdir+rtl/include; echo +define+TB_NETLIST; \
	  echo dv/tb/tb_axi_mem.sv; echo dv/tb/tb_top.sv; echo dv/tb/tb_reset_known.sv; \
	  echo $(GATE_NETLIST); cat dv/macros.f; ls $(GATE_CELLS); } > build/gate/files.f
	@failed=""; \
	for case in $(GATE_CASES); do \
	  folder=build/gate/$$case; mkdir -p $$folder/case; start=$$(date +%s); \
	  knobs=$$($(PYTHON) scripts/run_tests.py --knobs top_$$case) \
	    && $(PYTHON) dv/model/get_case.py --case $$case --out $$folder/case > $$folder/prep.log 2>&1 \
	    && { $(call GATE_SIM,$$folder/case,$$knobs) > $$folder/sim.log 2>&1; status=$$?; \
	         tail -n 5 $$folder/sim.log; \
	         test $$status -eq 0 && grep -q "TEST PASSED" $$folder/sim.log \
	           && grep -q "reset check: control outputs known" $$folder/sim.log \
	           && ! grep -q "control output unknown" $$folder/sim.log; } \
	    && echo "gate $$case: passed in $$(( $$(date +%s) - start )) s" \
	    || { echo "gate $$case: FAILED, logs in $$folder"; failed="$$failed $$case"; }; \
	done; \
	if [ -n "$$failed" ]; then echo "gate failed:$$failed"; exit 1; fi

clean:
	rm -rf build
