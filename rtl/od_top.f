// File list of the Omaha-DSP core complex, in dependency order. Paths from the repository
// root; use with +incdir+rtl/pkg.
rtl/pkg/od_pkg.sv
rtl/pkg/od_bus_pkg.sv
-f rtl/common/od_common.f
-f rtl/tcm/od_tcm.f
-f rtl/axi/od_axi.f
-f rtl/irq/od_irq.f
-f rtl/biu/od_biu.f
-f rtl/pmp/od_pmp.f
-f rtl/hwloop/od_hwloop.f
-f rtl/fetch/od_fetch.f
-f rtl/align/od_align.f
-f rtl/debug/od_debug.f
-f rtl/core/od_core.f
rtl/top/od_top.sv
rtl/top/od_top_sensor_hub.sv
