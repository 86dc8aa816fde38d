`verilator_config
// Interfaces carry clk and rst_n for checkers; not every modport reads them
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*" -match "*'rst_n'*"
// Package constants are shared by every unit; one build does not use them all
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/*"
// The refinement counts zoom blocks by their last beat and the ingest replays whole chains,
// so the replay interface's pass_done and req_center are driven but not read
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/swr_replay_if.sv" -match "*'pass_done'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/swr_replay_if.sv" -match "*'req_center'*"
// AP-lite has 64 sessions, so the scheduler reads only the low session bits of outcomes
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/swr_xchg_if.sv" -match "*'out_session'*"
