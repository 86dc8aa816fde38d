[tasks]
bmc: default
prove
deep
cover
deepcover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
deep: mode bmc
deep: depth 56
cover: mode cover
cover: depth 64
deepcover: mode cover
deepcover: depth 60

[engines]
prove: abc pdr
bmc: smtbmc bitwuzla
deep: smtbmc bitwuzla
cover: smtbmc bitwuzla
deepcover: smtbmc bitwuzla

[script]
deep: read_slang -G NUM_SESSIONS=2 -G SHORT_CONFIG=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
deepcover: read_slang -G NUM_SESSIONS=2 -G SHORT_CONFIG=1 --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
prove: read_slang --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
bmc: read_slang --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
cover: read_slang --top swr_sched_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_credit_if.sv swr_win_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv swr_sched_pkg.sv swr_sched_ram.sv swr_sched_decide.sv swr_sched_head.sv swr_sched.sv swr_sched_formal.sv
prep -top swr_sched_formal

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
