[tasks]
fullbmc2: default
deepbmc2: default
deepcover2: default
claims2: default
cover2: default
bmc2: default
fullcover2
bmc4
deepbmc4
prove2

[options]
bmc2: mode bmc
bmc2: depth 20
cover2: mode cover
cover2: depth 20
deepcover2: mode cover
deepcover2: depth 32
deepcover2: skip 28
deepbmc2: mode bmc
deepbmc2: depth 32
bmc4: mode bmc
bmc4: depth 20
deepbmc4: mode bmc
deepbmc4: depth 32
prove2: mode prove
claims2: mode bmc
claims2: depth 20
fullbmc2: mode bmc
fullbmc2: depth 32
fullcover2: mode cover
fullcover2: depth 32
fullcover2: skip 28

[engines]
bmc2: abc bmc3
cover2: smtbmc --nopresat yices
deepcover2: smtbmc --nopresat yices
deepbmc2: abc bmc3 -c
bmc4: abc bmc3
deepbmc4: abc bmc3 -c
prove2: abc scorr; dc2; pdr
claims2: abc bmc3
fullbmc2: abc bmc3 -c
fullcover2: smtbmc --nopresat yices

[script]
bmc2: read_slang -G SLOTS=2 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
fullbmc2: read_slang -G SLOTS=2 -G HAS_INITIATOR=1 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
fullcover2: read_slang -G SLOTS=2 -G HAS_INITIATOR=1 -G GUIDE=1 -G DEEP_COVER=1 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
deepbmc2: read_slang -G SLOTS=2 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
bmc4: read_slang -G SLOTS=4 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
deepbmc4: read_slang -G SLOTS=4 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
cover2: read_slang -G SLOTS=2 -G GUIDE=1 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
deepcover2: read_slang -G SLOTS=2 -G GUIDE=1 -G DEEP_COVER=1 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
prove2: read_slang -G SLOTS=2 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
claims2: read_slang -G SLOTS=2 -G CHECK_CLAIMS=1 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv fakeregfile_32x46.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_open.sv swr_matcher_exec.sv swr_matcher_issue.sv swr_matcher_pipe.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher_opens.sv swr_matcher_table.sv swr_matcher_store.sv swr_matcher_slots.sv swr_matcher.sv swr_join_op_names.sv swr_matcher_formal.sv
prep -top swr_matcher_formal

[files]
../../rtl/pkg/swr_pkg.sv
../../rtl/pkg/swr_cfg_pkg.sv
../../rtl/if/swr_vr_if.sv
../../rtl/if/swr_xchg_if.sv
../../rtl/if/swr_ftab_join_if.sv
../../rtl/common/swr_ram_sp.sv
../../rtl/common/swr_ram_1r1w.sv
../../rtl/common/swr_fifo.sv
../../rtl/matcher/swr_matcher_pkg.sv
../../rtl/matcher/swr_matcher_emit.sv
../../rtl/matcher/swr_matcher_issue.sv
../../rtl/matcher/swr_matcher_pipe.sv
../../rtl/matcher/swr_matcher_open.sv
../../rtl/matcher/swr_matcher_exec.sv
../../rtl/matcher/swr_matcher_data.sv
../../rtl/matcher/swr_matcher_sweep.sv
../../rtl/matcher/swr_matcher_opens.sv
../../rtl/matcher/swr_matcher_table.sv
../../rtl/matcher/swr_matcher_store.sv
../../rtl/matcher/swr_matcher_slots.sv
../../rtl/matcher/swr_matcher.sv
fakeregfile_64x64.sv
../../rtl/ram/fakeregfile_32x46.sv
swr_join_op_names.sv
swr_matcher_formal.sv
