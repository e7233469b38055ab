// Bus interface unit, in dependency order (needs rtl/pkg and rtl/common first).
rtl/biu/od_biu.sv
