// od_irq_morph_check: the cycle of every morph step, checked against od_irq_model. In every
// cycle the testbench gives the controller's effective priority of every source (its
// registered state of the cycle) and the model's (the specification's: a step of MSTEP
// towards MLIMIT in the cycle after the MPERIOD-th counted waiting cycle, held from the
// acknowledge until the entry ends, kept over a withdrawn entry, PRIO again on a done that
// does not withdraw the entry, an SRC_CFG write or a cycle neither waiting nor active); a
// difference is a failure, so a step one cycle early or late, a wrong period, step or limit,
// a missed restart or a restart at a withdrawal fails, whether or not that source is
// presented. It counts the steps it saw the model make
// (changes of a source's effective priority other than a return to PRIO) and reports them;
// a run that checks no step fails.
class od_irq_morph_check;
  localparam int unsigned NumIds = 65;

  int unsigned prev[NumIds];
  bit          seen[NumIds];
  int unsigned steps;
  int unsigned checks;
  int unsigned mismatches;
  string       first_msg;
  string       msg;  // the last mismatch

  function new();
    steps = 0;
    checks = 0;
    mismatches = 0;
    first_msg = "";
    msg = "";
    for (int unsigned i = 0; i < NumIds; i++) seen[i] = 0;
  endfunction

  // After a reset the effective priorities restart from PRIO = 0: no step is counted.
  function void reset();
    for (int unsigned i = 0; i < NumIds; i++) seen[i] = 0;
  endfunction

  // Source i in cycle t: dut_eff from the controller, model_eff and prio from the model.
  function bit sample (longint t, int unsigned i, int unsigned dut_eff, int unsigned model_eff,
                       int unsigned prio);
    checks++;
    if (seen[i] && (model_eff != prev[i]) && (model_eff != prio)) steps++;
    prev[i] = model_eff;
    seen[i] = 1;
    if (dut_eff != model_eff) begin
      mismatches++;
      msg = $sformatf("cycle %0d source %0d: effective priority %0d, expected %0d", t, i, dut_eff,
                      model_eff);
      if (first_msg == "") first_msg = msg;
      return 0;
    end
    return 1;
  endfunction
endclass
