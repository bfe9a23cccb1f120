# commands of the project's simulator, synthesis, router and equivalence checker
SIM        ?= tools/sim
ELAB_CMD    = gatesyn lint --top en_top --rules chip --no-latches -f rtl/en_top.f
