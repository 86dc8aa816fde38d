# Tool commands for the project's make targets

SIM_COCOTB := tools/run_cocotb.sh

# elab_check(top, source files, macro models): refuse latches, loops, undriven and multiply driven nets
elab_check = gatesyn lint --top $(1) --rules chip --no-latches $(foreach model,$(3),--ours $(model)) $(2)

# check_tools: the simulator and synthesis must be on PATH
SIM_AND_SYNTH_TOOLS := poppy gatesyn

# random_start(seed, module): simulator words that start one module from a random two-state
# state drawn from the seed, as silicon powers up
random_start = --two-state=random:$(1) --two-state-module $(2)
