// od_test_base: common part of every top-level test. Holds the environment and the program
// under test, loads the program into the reference model, and lets a derived test configure
// the agents (configure) and add stimulus (stimulus) while the program runs. +dbg_check=NAME
// adds the debug-unit check NAME (od_dbg_check_sequence) beside the stimulus.
typedef class od_dbg_check_sequence;

class od_test_base;
  od_env env;
  string elf_path;
  int config_sel;

  function new(od_env env, string elf_path, int config_sel);
    this.env = env;
    this.elf_path = elf_path;
    this.config_sel = config_sel;
  endfunction

  // Agent settings before reset release.
  virtual function void configure();
  endfunction

  // Stimulus during the run; returns when done (the program's end stops the test).
  virtual task stimulus();
  endtask

  task run();
    configure();
    void'(env.sb.init(elf_path, config_sel));
    env.run();
    begin
      od_dbg_check_sequence dbg_check;
      dbg_check = new(env, config_sel);
      if (dbg_check.enabled()) begin
        fork
          dbg_check.run();
        join_none
      end
    end
    stimulus();
  endtask
endclass
