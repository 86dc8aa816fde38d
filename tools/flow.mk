# Tool commands for the project's make targets

SIM_COCOTB := tools/run_cocotb.sh
