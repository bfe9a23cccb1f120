# commands of the project's simulator, synthesis, router and equivalence checker
SIM        ?= tools/sim

# elaboration check: refuses latches, loops, undriven and multiply driven nets
ELAB_CMD    = gatesyn lint --top $(TOP) --rules chip --no-latches --ours syn/macros.v \
              --empty-blackboxes -f $(TOP_F)

# full-size synthesis at the slow corner, macros' libraries last
ASAP7_LIB   = $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS  = $(foreach f,AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                SIMPLE_RVT_SS_nldm_211120.lib.gz,--lib $(ASAP7_LIB)/asap7sc7p5t_$(f)) \
              $(foreach m,fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64, \
                --lib $(ASAP7_LIB)/$(m).lib)
SYNTH_CMD   = mkdir -p build/synth && gatesyn --top $(TOP) $(SYNTH_LIBS) --threads $(JOBS) \
              --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --sdc syn/constraints.sdc \
              --same-polarity -o build/synth/$(TOP).v -f $(TOP_F) > build/synth/$(TOP).log 2>&1 \
              && tail -n 40 build/synth/$(TOP).log
