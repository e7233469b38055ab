// od_mac_tb_monitor: samples the W outputs and the architectural accumulators of the MAC
// unit once per cycle. Called by the environment after the driver has applied the inputs of
// the cycle and the combinational outputs have settled.
class od_mac_tb_monitor;
  virtual od_mac_tb_if vif;

  function new(virtual od_mac_tb_if vif_i);
    vif = vif_i;
  endfunction

  function od_mac_tb_obs sample (longint unsigned cycle);
    od_mac_tb_obs o = new();
    o.cycle        = cycle;
    o.w_gpr_valid  = vif.w_gpr_valid;
    o.w_gpr_result = vif.w_gpr_result;
    o.w_acc_we     = vif.w_acc_we;
    o.w_z          = vif.w_z;
    o.w_n          = vif.w_n;
    o.w_v          = vif.w_v;
    foreach (o.acc[i]) o.acc[i] = vif.acc[i];
    return o;
  endfunction
endclass
