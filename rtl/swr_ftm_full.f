-F pkg/pkg.f
pkg/swr_reg_pkg.sv
-F if/if.f
-F common/common.f
-F timebase/timebase.f
-F ingest/ingest.f
-F ifft/ifft.f
-F cir/cir.f
-F refine/refine.f
-F sched/sched.f
-F matcher/matcher.f
-F rtt/rtt.f
-F host/host.f
top/swr_core.sv
top/swr_ftm_full.sv
