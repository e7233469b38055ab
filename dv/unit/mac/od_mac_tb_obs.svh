// od_mac_tb_obs: the outputs of the MAC unit in one cycle, as the monitor sampled them
// (inputs of the cycle applied, before the clock edge that ends it).
class od_mac_tb_obs;
  longint unsigned cycle;
  bit              w_gpr_valid;
  bit [31:0]       w_gpr_result;
  bit              w_acc_we;
  bit              w_z;
  bit              w_n;
  bit              w_v;
  bit [ACC_W-1:0]  acc [NUM_ACC];
endclass
