[tasks]
prove2: default
cover2: default
claims2
prove4

[options]
prove2: mode prove
prove4: mode prove
cover2: mode cover
cover2: depth 40
claims2: mode bmc
claims2: depth 30

[engines]
prove2: abc pdr
prove4: abc pdr
cover2: btor btormc
claims2: abc bmc3

[script]
prove2: read_slang -G SLOTS=2 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_exec.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher.sv swr_matcher_formal.sv
cover2: read_slang -G SLOTS=2 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_exec.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher.sv swr_matcher_formal.sv
claims2: read_slang -G SLOTS=2 -G CHECK_CLAIMS=1 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_exec.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher.sv swr_matcher_formal.sv
prove4: read_slang -G SLOTS=4 --top swr_matcher_formal swr_pkg.sv swr_cfg_pkg.sv swr_vr_if.sv swr_xchg_if.sv swr_ftab_join_if.sv swr_ram_sp.sv swr_ram_1r1w.sv swr_fifo.sv fakeregfile_64x64.sv swr_matcher_pkg.sv swr_matcher_emit.sv swr_matcher_exec.sv swr_matcher_data.sv swr_matcher_sweep.sv swr_matcher.sv swr_matcher_formal.sv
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
../../rtl/matcher/swr_matcher_exec.sv
../../rtl/matcher/swr_matcher_data.sv
../../rtl/matcher/swr_matcher_sweep.sv
../../rtl/matcher/swr_matcher.sv
fakeregfile_64x64.sv
swr_matcher_formal.sv
