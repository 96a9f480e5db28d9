# tool bindings for the make targets; every other file names the steps only

SIM_BIN    ?= poppy
SYNTH_BIN  ?= gatesyn

# compile and run one simulation: $(call sim_run,files,top,seed,extra)
# a random two-state start is given to the design under test
sim_run = $(SIM_BIN) sim $(1) --top $(2) --seed $(3) --two-state=random:$(3) --stop-after-errors 20 $(4)

# random start state for the unit named in $(1)
sim_random_start = --two-state-module $(1)

# synthesis read of the whole design: latches, loops, undriven and multiply driven nets are refused
elab_run = $(SYNTH_BIN) lint --top $(1) --rules chip --no-latches --check-all \
	--ours rtl/macros/fakeram7_2048x39.sv --ours rtl/macros/fakeram7_256x256.sv \
	--ours rtl/macros/fakeregfile_128x64.sv -D FTB_ASAP7_MACROS -D FTB_NO_ASSERT $(2)

# synthesis at the slow corner with the macro build: $(call synth_run,out_dir,threads,top)
synth_run = $(SYNTH_BIN) tools/synth.tcl $(1) $(2) $(3)
