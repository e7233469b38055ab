// od_model_dpi.svh: SystemVerilog imports of the reference model's DPI-C functions.
//
// Include inside the package or class scope that calls the model. The C side is
// od_model.h; every output is a 32-bit unsigned value. od_model_step executes one instruction
// (or takes the trap it raises) and returns 0, nonzero on an internal model error.
`ifndef OD_MODEL_DPI_SVH_
`define OD_MODEL_DPI_SVH_

import "DPI-C" function int od_model_init(
  input string elf_path,
  input int cfg
);
import "DPI-C" function int od_model_load_elf(input string elf_path);
import "DPI-C" function int od_model_step(
  output int unsigned pc,
  output int unsigned insn,
  output int unsigned rd_addr,
  output int unsigned rd_wdata,
  output int unsigned rd2_addr,
  output int unsigned rd2_wdata,
  output int unsigned frd_we,
  output int unsigned frd_addr,
  output int unsigned frd_wdata,
  output int unsigned mem_addr,
  output int unsigned mem_rmask,
  output int unsigned mem_wmask,
  output int unsigned mem_wdata,
  output int unsigned trap,
  output int unsigned pc_next
);
// The load fields of the last od_model_step: requested bytes of the next word, the two words.
import "DPI-C" function void od_model_last_mem(
  output int unsigned mem_rmask_hi,
  output int unsigned mem_rdata,
  output int unsigned mem_rdata_hi
);
import "DPI-C" function void od_model_set_csr(
  input int unsigned addr,
  input int unsigned value
);
import "DPI-C" function void od_model_set_reg(
  input int unsigned rd,
  input int unsigned value
);
import "DPI-C" function int unsigned od_model_read_mem(input int unsigned addr);
import "DPI-C" function void od_model_write_mem(
  input int unsigned addr,
  input int unsigned value
);
import "DPI-C" function int unsigned od_model_bus_errors();
import "DPI-C" function int unsigned od_model_bus_errors_unreported();
import "DPI-C" function void od_model_raise_irq(input int unsigned cause);
import "DPI-C" function void od_model_set_irq_level(input int unsigned level);
import "DPI-C" function int od_model_cycle(
  input int unsigned sync_lo,
  input int unsigned sync_hi,
  input int unsigned entry,
  input int unsigned halted,
  input int unsigned serial_wait,
  input int unsigned rd_req,
  input int unsigned rd_addr,
  input int unsigned mispredict,
  input int unsigned mispredict_pc,
  input int unsigned lb_fill,
  input int unsigned bus_err,
  input int unsigned bus_err_addr
);
import "DPI-C" function int unsigned od_model_corner_count(input int unsigned id);
import "DPI-C" function int od_model_intr_taken(
  output int unsigned cause,
  output int unsigned level
);
import "DPI-C" function string od_model_error();
import "DPI-C" function void od_model_set_freg(
  input int unsigned rd,
  input int unsigned value
);
import "DPI-C" function int unsigned od_model_get_reg(input int unsigned r);
import "DPI-C" function int unsigned od_model_get_pc();
import "DPI-C" function int unsigned od_model_get_freg(input int unsigned r);
import "DPI-C" function int unsigned od_model_get_csr(input int unsigned addr);
import "DPI-C" function int od_model_write_csr(
  input int unsigned addr,
  input int unsigned value
);
import "DPI-C" function int unsigned od_model_get_acc_lo(input int unsigned a);
import "DPI-C" function int unsigned od_model_get_acc_hi(input int unsigned a);
import "DPI-C" function int unsigned od_model_get_ptr(
  input int unsigned field,
  input int unsigned p
);
import "DPI-C" function void od_model_set_ptr(
  input int unsigned field,
  input int unsigned p,
  input int unsigned value
);
import "DPI-C" function int od_model_elf_symbol(
  input string name,
  output int unsigned value
);

`endif  // OD_MODEL_DPI_SVH_
