rtl/tcm/od_tcm_ecc_pkg.sv
rtl/tcm/od_secded_enc.sv
rtl/tcm/od_secded_dec.sv
rtl/tcm/od_tcm_init.sv
rtl/tcm/od_tcm_scrub.sv
rtl/tcm/od_tcm.sv
