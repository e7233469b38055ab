rtl/tcm/od_tcm.sv
