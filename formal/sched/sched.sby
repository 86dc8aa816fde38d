[tasks]
prove: default
provelite: default
cover4: default
cover: default
coverinit: default
prove2: default
prove2lite: default
coverdur:

[options]
prove: mode prove
prove: depth 14
prove2: mode prove
prove2: depth 14
provelite: mode prove
provelite: depth 14
prove2lite: mode prove
prove2lite: depth 14
cover: mode cover
cover: depth 48
cover: skip 45
cover4: mode cover
cover4: depth 56
cover4: skip 49
coverinit: mode cover
coverinit: depth 32
coverinit: skip 28
coverdur: mode cover
coverdur: depth 40
coverdur: skip 36

[engines]
prove: smtbmc bitwuzla
prove2: smtbmc bitwuzla
provelite: smtbmc bitwuzla
prove2lite: smtbmc bitwuzla
cover: smtbmc --nopresat yices
cover4: smtbmc --nopresat yices
coverinit: smtbmc --nopresat yices
coverdur: smtbmc --nopresat yices

[script]
prove: read_slang --no-proc -G TICK_CYCLES=0 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
prove2: read_slang --no-proc -G NUM_SESSIONS=2 -G WHEEL_SLOTS=2 -G TICK_CYCLES=0 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
provelite: read_slang --no-proc -G TICK_CYCLES=0 -G INITIATOR=0 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
prove2lite: read_slang --no-proc -G NUM_SESSIONS=2 -G WHEEL_SLOTS=2 -G TICK_CYCLES=0 -G INITIATOR=0 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
cover: read_slang --no-proc -G NUM_SESSIONS=2 -G WHEEL_SLOTS=2 -G TICK_CYCLES=1 -G SHORT_CONFIG=1 -G GUIDE=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
coverinit: read_slang --no-proc -G NUM_SESSIONS=2 -G WHEEL_SLOTS=2 -G TICK_CYCLES=1 -G SHORT_CONFIG=1 -G SHORT_ROLE=1 -G DEEP_COVER=0 -G GUIDE=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
coverdur: read_slang --no-proc -G NUM_SESSIONS=2 -G WHEEL_SLOTS=2 -G TICK_CYCLES=1 -G SHORT_CONFIG=1 -G SHORT_ROLE=1 -G GUIDE=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
cover4: read_slang --no-proc -G TICK_CYCLES=1 -G SHORT_CONFIG=1 -G GUIDE=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
proc -norom
prep -top swr_sched_formal
prove: memory_map
prove: opt -fast
prove2: memory_map
prove2: opt -fast
provelite: memory_map
provelite: opt -fast
prove2lite: memory_map
prove2lite: opt -fast
cover: chformal -assert -remove
cover: memory_map
cover: opt -fast
cover4: chformal -assert -remove
cover4: memory_map
cover4: opt -fast
coverinit: chformal -assert -remove
coverinit: memory_map
coverinit: opt -fast
coverdur: chformal -assert -remove
coverdur: memory_map
coverdur: opt -fast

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
