[tasks]
bmc: default
cover: default
bmc4: default
cover4: default
deepcover
full

[options]
bmc: mode bmc
bmc: depth 52
cover: mode cover
cover: depth 48
cover: skip 45
bmc4: mode bmc
bmc4: depth 56
cover4: mode cover
cover4: depth 56
cover4: skip 49
deepcover: mode cover
deepcover: depth 64
deepcover: skip 45
full: mode bmc
full: depth 40

[engines]
bmc: abc scorr; dc2; bmc3
bmc4: abc scorr; dc2; bmc3
full: abc scorr; dc2; bmc3
cover: smtbmc --nopresat yices
cover4: smtbmc --nopresat yices
deepcover: smtbmc --nopresat yices

[script]
bmc: read_slang -G NUM_SESSIONS=2 -G WHEEL_SLOTS=2 -G TICK_CYCLES=1 -G SHORT_CONFIG=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
cover: read_slang -G NUM_SESSIONS=2 -G WHEEL_SLOTS=2 -G TICK_CYCLES=1 -G SHORT_CONFIG=1 -G GUIDE=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
bmc4: read_slang -G TICK_CYCLES=1 -G SHORT_CONFIG=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
cover4: read_slang -G TICK_CYCLES=1 -G SHORT_CONFIG=1 -G GUIDE=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
deepcover: read_slang -G NUM_SESSIONS=2 -G WHEEL_SLOTS=2 -G TICK_CYCLES=1 -G SHORT_CONFIG=1 -G GUIDE=1 -G DEEP_COVER=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
full: read_slang --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
prep -top swr_sched_formal
cover: memory_map
cover: opt -fast
cover4: memory_map
cover4: opt -fast
deepcover: memory_map
deepcover: opt -fast

[files]
../../rtl/pkg/swr_pkg.sv
../../rtl/pkg/swr_cfg_pkg.sv
../../rtl/if/swr_vr_if.sv
../../rtl/if/swr_xchg_if.sv
../../rtl/if/swr_credit_if.sv
../../rtl/if/swr_win_if.sv
../../rtl/common/swr_ram_sp.sv
../../rtl/common/swr_ram_1r1w.sv
../../rtl/common/swr_fifo.sv
../../rtl/sched/swr_sched_pkg.sv
../../rtl/sched/swr_sched_ram.sv
../../rtl/sched/swr_sched_decide.sv
../../rtl/sched/swr_sched_head.sv
../../rtl/sched/swr_sched.sv
swr_sched_formal.sv
