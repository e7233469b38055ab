// Simulation models of the ASAP7 platform RAM macros that od_ram_1p instantiates when
// OD_TECH_ASAP7 is defined. For simulation only: the synthesis flow takes the macros from
// their Liberty and LEF views (syn/flow.mk). Paths from the repository root.
rtl/common/tech/od_fakeram_model.sv
rtl/common/tech/fakeram_512x8.sv
rtl/common/tech/fakeram7_2048x39.sv
rtl/common/tech/fakeram7_256x32.sv
