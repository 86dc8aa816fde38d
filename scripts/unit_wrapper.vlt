`verilator_config
// A unit alone leaves unread the interface signals that only its partner in the core reads
lint_off -rule UNUSEDSIGNAL -file "*/rtl/if/*"
// Every package of the build is read, and a unit alone uses few of their constants
lint_off -rule UNUSEDPARAM -file "*/rtl/*/*_pkg.sv"
// The wrapper keeps the units' own port name abort, which the units waive where they declare it
lint_off -rule SYMRSVDWORD -file "*" -match "*'abort'*"
