`verilator_config
// Interfaces carry clk and rst_n for checkers; not every modport reads them
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*" -match "*'clk'*"
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*" -match "*'rst_n'*"
// Package constants are shared by every unit; one build does not use them all
lint_off -rule UNUSEDPARAM -file "*/rtl/pkg/*"
