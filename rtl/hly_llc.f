// ============================================================================
// hly_llc.f : RTL of the cache
// ============================================================================

-f rtl/common/common.f
-f rtl/regs/regs.f
-f rtl/maint/maint.f
-f rtl/host/host.f
-f rtl/xbar/xbar.f
-f rtl/slice/slice.f
-f rtl/mem/mem.f
-f rtl/stash/stash.f
-f rtl/ring/ring.f
rtl/top/hly_llc.sv
