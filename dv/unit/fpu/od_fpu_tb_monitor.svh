// od_fpu_tb_monitor: samples the inputs the driver applied and the outputs of the FPU once
// per cycle. Called by the environment after the driver has applied the inputs of the cycle
// and the combinational outputs (in_ready) have settled.
class od_fpu_tb_monitor;
  virtual od_fpu_tb_if vif;

  function new(virtual od_fpu_tb_if vif_i);
    vif = vif_i;
  endfunction

  function od_fpu_tb_obs sample (longint unsigned cycle);
    od_fpu_tb_obs o = new();
    o.cycle      = cycle;
    o.rst_n      = vif.rst_n;
    o.in_valid   = vif.in_valid;
    o.in_ready   = vif.in_ready;
    o.tag        = vif.tag;
    o.op         = vif.op;
    o.a          = vif.a;
    o.b          = vif.b;
    o.divsqrt_retire = vif.divsqrt_retire;
    o.stall      = vif.stall;
    o.kill       = vif.kill;
    o.kill_e1    = vif.kill_e1;
    o.out_valid  = vif.out_valid;
    o.out_result = vif.out_result;
    o.out_fflags = vif.out_fflags;
    o.out_int    = vif.out_int;
    return o;
  endfunction
endclass
