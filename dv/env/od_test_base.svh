// od_test_base: common part of every top-level test. Holds the environment and the program
// under test, loads the program into the reference model, and lets a derived test configure
// the agents (configure) and add stimulus (stimulus) while the program runs.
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
    stimulus();
  endtask
endclass
