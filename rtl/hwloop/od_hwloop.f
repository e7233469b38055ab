// Hardware-loop unit: shared loop-step package, the front-end part (used by od_fetch) and the
// back-end part (used by od_core). Needs rtl/pkg/od_pkg.sv first.
rtl/hwloop/od_hwloop_pkg.sv
rtl/hwloop/od_hwloop_fetch.sv
rtl/hwloop/od_hwloop.sv
