rtl/common/od_ram_1p.sv
rtl/common/od_ram_2p.sv
rtl/common/od_clk_gate.sv
rtl/common/od_sync.sv
rtl/common/od_reset_sync.sv
rtl/common/od_reset_clear_sync.sv
rtl/common/od_reset_cdc.sv
rtl/common/od_pulse_cdc.sv
rtl/common/od_handshake_cdc.sv
rtl/common/od_fifo.sv
rtl/common/od_spill_reg.sv
rtl/common/od_arb_fixed.sv
rtl/common/od_arb_rr.sv
