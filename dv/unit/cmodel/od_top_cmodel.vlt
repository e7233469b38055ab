// Settings of the C++-driven model (od_top_cmodel.cc): the behavioural TCM RAM arrays and the
// reset synchronizers' flops are public, so that the harness loads the program and starts the
// synchronizers out of reset through VPI.
`verilator_config

public_flat_rw -module "od_ram_1p" -var "mem_q"
public_flat_rw -module "od_reset_sync" -var "chain_q"
