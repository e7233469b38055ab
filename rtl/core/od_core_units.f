rtl/core/od_rvc_expander.sv
rtl/core/od_decoder_base.sv
rtl/core/od_decoder_dsp.sv
rtl/core/od_decoder.sv
rtl/core/od_regfile.sv
rtl/core/od_alu.sv
rtl/core/od_branch_unit.sv
rtl/core/od_mul.sv
rtl/core/od_div.sv
