# commands of the project's simulator, synthesis, router and equivalence checker
SIM        ?= tools/sim

# elaboration check: refuses latches, loops, undriven and multiply driven nets
ELAB_CMD    = gatesyn lint --top $(TOP) --rules chip --no-latches --ours syn/macros.v \
              --empty-blackboxes -f $(TOP_F)

# full-size synthesis at the slow corner, units kept apart so that the cell report splits by unit
SYNTH_UNITS = en_host en_dma en_tier en_split en_lzc en_merge en_stripe en_rs en_get en_lzd
SYNTH_KEEP  = $(filter-out $(TOP),$(filter $(SYNTH_UNITS), \
                $(basename $(notdir $(shell grep -h '\.s\?v$$' $(TOP_F))))))
SYNTH_OUT   = build/synth/$(TOP)
SYNTH_CMD   = mkdir -p build/synth && gatesyn tools/synth.tcl $(TOP) $(TOP_F) $(SYNTH_OUT) $(JOBS) \
              $(SYNTH_KEEP) > $(SYNTH_OUT).log 2>&1 \
              && awk -v units='$(SYNTH_UNITS)' -f tools/synth_units.awk $(SYNTH_OUT).log \
              > $(SYNTH_OUT).units && grep -h '^Note: \[FLOW-04[0-6]' $(SYNTH_OUT).log && cat $(SYNTH_OUT).units
