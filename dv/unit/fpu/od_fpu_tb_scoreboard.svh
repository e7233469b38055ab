// od_fpu_tb_scoreboard: checks every cycle of the FPU against the vectors and the
// specification's timing (od_fpu_tb_pipe):
// - in_ready: high for a pipelined operation in E1; for FDIV.S/FSQRT.S high from the cycle
//   the divide unit's rule gives (DivSqrtE1Cycles - 1 cycles after a set-up in the first E1
//   cycle; a replay takes a squashed operation with the same tag; od_fpu_tb_pipe);
// - out_valid: high exactly in the cycles where the model has a vector in W, so every result
//   appears at its documented cycle (t+2, or t+29 for FDIV.S/FSQRT.S entering E1 at t, plus
//   stalls) and nothing comes out for a squashed operation or in reset;
// - with out_valid: result, fflags and out_int equal the vector's expected values, in every
//   cycle the result is shown (also while stalled, and in the cycle of a kill).
// A vector is checked when W delivers it; a wrong W content counts one mismatch per stay in W.
// Also counts the pipeline events the run reached (stalls and kills of iterating operations,
// kills with a result in W, back-to-back deliveries).
class od_fpu_tb_scoreboard;
  localparam int unsigned NumOps = int'(FPU_CLASS) + 1;
  localparam int unsigned NumEvents = 8;
  localparam int unsigned MaxReports = 30;

  od_fpu_tb_source src;
  od_fpu_tb_pipe   pipe;
  int unsigned     checked;
  int unsigned     mismatches;
  int unsigned     ready_mismatches;   // in_ready differs from the specification's timing
  int unsigned     valid_mismatches;   // a result missing, early, late or after a squash
  int unsigned     data_mismatches;    // wrong result, fflags or out_int
  int unsigned     reported;
  int unsigned     per_op[NumOps];
  int unsigned     per_op_rm[NumOps][5];
  bit              w_bad;          // the current stay in W has been counted as a mismatch
  bit              delivered_last;  // W delivered in the previous cycle
  int unsigned     events[NumEvents];
  // latency from the first cycle in E1 to the delivery in W, of flights without a stall
  longint unsigned flight_start[int];   // by vector: cycle its current flight entered E1
  bit              flight_stalled[int];  // by vector: its current flight saw a stall
  int unsigned     lat_min[2];          // [0] pipelined, [1] FDIV/FSQRT
  int unsigned     lat_max[2];
  int unsigned     lat_count[2];
  string           event_names[NumEvents];

  function new(od_fpu_tb_source src_i);
    src  = src_i;
    pipe = new();
    checked        = 0;
    mismatches     = 0;
    ready_mismatches = 0;
    valid_mismatches = 0;
    data_mismatches = 0;
    reported       = 0;
    w_bad          = 1'b0;
    delivered_last = 1'b0;
    foreach (per_op[i]) per_op[i] = 0;
    foreach (per_op_rm[i, j]) per_op_rm[i][j] = 0;
    foreach (events[i]) events[i] = 0;
    foreach (lat_min[i]) begin
      lat_min[i]   = '1;
      lat_max[i]   = 0;
      lat_count[i] = 0;
    end
    event_names[0] = "stall during FDIV/FSQRT iteration";
    event_names[1] = "kill_i during FDIV/FSQRT iteration";
    event_names[2] = "kill_e1_i during FDIV/FSQRT iteration";
    event_names[3] = "kill_i or kill_e1_i at FDIV/FSQRT hand-over";
    event_names[4] = "kill_i with a result in W";
    event_names[5] = "kill_e1_i with E2 or W occupied";
    event_names[6] = "back-to-back deliveries";
    event_names[7] = "reset with operations in flight";
  endfunction

  function void mismatch(od_fpu_tb_obs o, string what);
    mismatches++;
    if (reported < MaxReports) begin
      reported++;
      $display("fpu: MISMATCH cycle %0d: %s", o.cycle, what);
    end
  endfunction

  function void count_events(od_fpu_tb_obs o, bit iter_in_e1);
    if (iter_in_e1 && !o.in_ready && o.stall) events[0]++;
    if (iter_in_e1 && !o.in_ready && o.kill) events[1]++;
    if (iter_in_e1 && !o.in_ready && o.kill_e1) events[2]++;
    if (iter_in_e1 && o.in_ready && (o.kill || o.kill_e1)) events[3]++;
    if (o.kill && pipe.w_tag >= 0) events[4]++;
    if (o.kill_e1 && (pipe.e2_tag >= 0 || pipe.w_tag >= 0)) events[5]++;
  endfunction

  // Notes where each flight starts (first cycle in E1) and whether a stall touched it; a
  // squash ends the flight.
  function void track_latency(od_fpu_tb_obs o);
    int squashed[$];
    if (o.in_valid && !flight_start.exists(int'(o.tag))) begin
      flight_start[int'(o.tag)]   = o.cycle;
      flight_stalled[int'(o.tag)] = 1'b0;
    end
    if (o.stall) begin
      if (o.in_valid) flight_stalled[int'(o.tag)] = 1'b1;
      if (pipe.e2_tag >= 0) flight_stalled[pipe.e2_tag] = 1'b1;
      if (pipe.w_tag >= 0) flight_stalled[pipe.w_tag] = 1'b1;
    end
    pipe.squashed(o, squashed);
    foreach (squashed[i]) flight_start.delete(squashed[i]);
  endfunction

  function void check(od_fpu_tb_obs o);
    bit    iter_in_e1;
    bit    bad;
    int    w_before;
    int    done;
    string msg;
    if (!o.rst_n) begin
      if (pipe.w_tag >= 0 || pipe.e2_tag >= 0) events[7]++;
      pipe.clear();
      pipe.clear_unit();
      flight_start.delete();
      w_bad          = 1'b0;
      delivered_last = 1'b0;
      if (o.out_valid) begin
        valid_mismatches++;
        mismatch(o, "out_valid high in reset");
      end
      return;
    end

    iter_in_e1 = o.in_valid && src.get(o.tag).iterative();
    if (o.in_valid) begin
      bit exp_ready = pipe.exp_ready(iter_in_e1);
      if (o.in_ready != exp_ready) begin
        msg = $sformatf("in_ready %0b, expected %0b", o.in_ready, exp_ready);
        msg = {msg, $sformatf(" after %0d cycles in E1 of ", pipe.e1_cycles)};
        ready_mismatches++;
        mismatch(o, {msg, src.get(o.tag).sprint()});
      end
    end
    count_events(o, iter_in_e1);

    if (o.out_valid != (pipe.w_tag >= 0)) begin
      valid_mismatches++;
      if (pipe.w_tag >= 0) begin
        mismatch(o, {"no result; expected W to hold ", src.get(pipe.w_tag).sprint()});
      end else begin
        msg = $sformatf("result %08h fflags %02h", o.out_result, o.out_fflags);
        mismatch(o, {"out_valid with W empty: ", msg});
      end
    end else if (o.out_valid) begin
      od_fpu_tb_vector v = src.get(pipe.w_tag);
      bad = o.out_result !== v.result || o.out_fflags !== v.fflags;
      bad = bad || o.out_int !== v.int_dest();
      if (!w_bad && bad) begin
        w_bad = 1'b1;
        data_mismatches++;
        msg = $sformatf("got %08h fflags %02h int %0b", o.out_result, o.out_fflags, o.out_int);
        mismatch(o, {v.sprint(), ": ", msg});
      end
    end

    track_latency(o);
    done = pipe.delivered(o);
    if (done >= 0) begin
      od_fpu_tb_vector v = src.get(done);
      checked++;
      per_op[v.op]++;
      per_op_rm[v.op][v.rm]++;
      if (delivered_last) events[6]++;
      if (!flight_stalled[done]) begin
        int unsigned k = v.iterative() ? 1 : 0;
        int unsigned lat = 32'(o.cycle - flight_start[done]);
        lat_count[k]++;
        if (lat < lat_min[k]) lat_min[k] = lat;
        if (lat > lat_max[k]) lat_max[k] = lat;
      end
    end
    delivered_last = done >= 0;

    w_before = pipe.w_tag;
    pipe.step(o);
    // a new stay in W starts when W moved (no stall) or was emptied
    if (!o.stall || o.kill || pipe.w_tag != w_before) w_bad = 1'b0;
  endfunction

  // Prints the per-operation counts and the events; returns 1 when every operation was
  // checked in every rounding mode and every event was reached.
  function bit report();
    bit complete = 1'b1;
    for (int unsigned op = 0; op < NumOps; op++) begin
      od_fpu_op_e op_e = od_fpu_op_e'(op[4:0]);
      $display("fpu: %-13s %5d vectors (rm 0..4: %0d %0d %0d %0d %0d)", op_e.name(), per_op[op],
               per_op_rm[op][0], per_op_rm[op][1], per_op_rm[op][2], per_op_rm[op][3],
               per_op_rm[op][4]);
      for (int unsigned rm = 0; rm < 5; rm++) if (per_op_rm[op][rm] == 0) complete = 1'b0;
    end
    $display("fpu: latency E1 to W, pipelined: %0d..%0d cycles over %0d unstalled results",
             lat_min[0], lat_max[0], lat_count[0]);
    $display("fpu: latency E1 to W, FDIV/FSQRT: %0d..%0d cycles over %0d unstalled results",
             lat_min[1], lat_max[1], lat_count[1]);
    $display("fpu: mismatches: in_ready %0d, out_valid %0d, result/fflags/out_int %0d",
             ready_mismatches, valid_mismatches, data_mismatches);
    foreach (events[i]) begin
      $display("fpu: event %-45s %0d", event_names[i], events[i]);
      if (events[i] == 0) complete = 1'b0;
    end
    return complete;
  endfunction
endclass
