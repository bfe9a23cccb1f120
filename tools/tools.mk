# commands of the project's simulator, synthesis, router and equivalence checker
SIM        ?= tools/sim

# elaboration check: refuses latches, loops, undriven and multiply driven nets
ELAB_CMD    = gatesyn lint --top $(TOP) --rules chip --no-latches --ours syn/macros.v \
              --empty-blackboxes -f $(TOP_F)

# Synthesis reads an SDC command that fails, the constraints' own error included, as a warning
# (SDC-002) and goes on; any such warning but the reading of -reference_pin fails the step.
SDC_CHECK   = ! grep 'SDC-002' $(1) | grep -v 'reference_pin is read as the clock at that pin'

# full-size synthesis at the slow corner, units kept apart so that the cell report splits by unit
SYNTH_UNITS = en_host en_dma en_tier en_split en_lzc en_merge en_hfc en_stripe en_rs en_get en_hfd en_lzd
SYNTH_KEEP  = $(filter-out $(TOP),$(filter $(SYNTH_UNITS), \
                $(basename $(notdir $(shell grep -h '\.s\?v$$' $(TOP_F))))))
SYNTH_OUT   = build/synth/$(TOP)
SYNTH_CMD   = mkdir -p build/synth && gatesyn tools/synth.tcl $(TOP) $(TOP_F) $(SYNTH_OUT) $(JOBS) \
              $(SYNTH_KEEP) > $(SYNTH_OUT).log 2>&1 && $(call SDC_CHECK,$(SYNTH_OUT).log) \
              && awk -v units='$(SYNTH_UNITS)' -f tools/synth_units.awk $(SYNTH_OUT).log \
              > $(SYNTH_OUT).units && grep -h '^Note: \[FLOW-04[0-6]' $(SYNTH_OUT).log && cat $(SYNTH_OUT).units

# layout of each unit: synthesis by the flow's variables, then the stock flow with the router
PNR_UNITS  = en_host en_dma en_tier en_split en_lzc en_merge en_hfc en_stripe en_rs en_get en_hfd en_lzd
PNR_CORES ?= 4
PNR_FLOW   = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) \
             WORK_HOME=$(CURDIR)/build/pnr/$(1) NUM_CORES=$(PNR_CORES) \
             OPENROAD_EXE=$(shell command -v laypnr) PNR_TOOL=laypnr
PNR_RESULT = $(CURDIR)/build/pnr/$(1)/results/asap7/enna_ec_$(1)/base
PNR_SYNTH  = rm -rf build/pnr/$(1) && mkdir -p $(call PNR_RESULT,$(1)) \
             && $(call PNR_FLOW,$(1)) run-yosys YOSYS_EXE=$(shell command -v gatesyn) \
                SYNTH_GATESYN_STAGES=$(CURDIR)/build/pnr/$(1)/stages RUN_YOSYS_ARGS=--orfs \
                > build/pnr/$(1)/synth.log 2>&1 && $(call SDC_CHECK,build/pnr/$(1)/synth.log) \
             && cp syn/constraints.sdc $(call PNR_RESULT,$(1))/1_2_yosys.sdc
PNR_LAYOUT = $(call PNR_FLOW,$(1)) -o $(call PNR_RESULT,$(1))/1_2_yosys.v \
             -o $(call PNR_RESULT,$(1))/1_2_yosys.sdc finish > build/pnr/$(1)/flow.log 2>&1

# reference of each unit for the equivalence check, then the check of its routed netlist
EQ_REF = mkdir -p build/pnr/$(1)/eq/ref && $(call PNR_FLOW,$(1)) run-yosys \
         YOSYS_EXE=$(shell command -v gatesyn) \
         RUN_YOSYS_ARGS="--orfs -ref $(CURDIR)/build/pnr/$(1)/eq/ref/ref.v" > build/pnr/$(1)/eq/ref.log 2>&1
EQ_STEPS ?= en_get en_hfc
EQ_WALL  ?= 7200
EQ_CMD = EQ_THREADS=$(JOBS) EQ_STEPS='$(EQ_STEPS)' EQ_WALL=$(EQ_WALL) tools/eqcheck.sh $(1)

# synthesized top level in the simulator, from unknown register values, with the kit's cell models;
# GATE_SIM takes the case folder and the knobs, and every case after the first starts from the
# image that the first one compiled
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
             $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_SIM   = poppy sim -f build/gate/files.f --top tb_top --seed 1 -nospecify --cache build/gate/cache \
             +case=$(1) $(2)
