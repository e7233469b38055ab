// od_dbg_check_sequence: the top-level checks of the debug unit, selected by the plusarg
// +dbg_check=NAME and run beside the program under test (od_test_base): watch (dbg_watch.S),
// ebreak (dbg_ebreak.S), regs (dbg_regs.S), inject (dbg_inject.S), reset (dbg_reset.S), cut
// (dbg_cut.S), pprot (dbg_pprot.S), tcm (dbg_tcm.S), hpm_user (dbg_hpm_user.S), step_loops
// (dbg_step_loops.S), ext (dbg_ext.S), lp_inject (dbg_lp_inject.S), xreset (dbg_xreset.S).
// Each scenario is a class derived from od_dbg_check_base; its checks come from the debug-unit
// chapter (ext: also the timing chapter; xreset: also the integration chapter) and the
// program's constants, never from the design. An unknown name fails the test.
class od_dbg_check_sequence;
  od_env env;
  int config_sel;
  string kind;

  function new(od_env env, int config_sel);
    this.env = env;
    this.config_sel = config_sel;
    if (!$value$plusargs("dbg_check=%s", kind)) kind = "";
  endfunction

  function bit enabled();
    return kind != "";
  endfunction

  task run();
    od_dbg_check_base s;
    case (kind)
      "watch": begin
        od_dbg_check_watch w;
        w = new(env, config_sel);
        s = w;
      end
      "ebreak": begin
        od_dbg_check_ebreak e;
        e = new(env);
        s = e;
      end
      "regs": begin
        od_dbg_check_regs g;
        g = new(env);
        s = g;
      end
      "inject": begin
        od_dbg_check_inject j;
        j = new(env);
        s = j;
      end
      "pprot": begin
        od_dbg_check_pprot p;
        p = new(env);
        s = p;
      end
      "cut": begin
        od_dbg_check_cut c;
        c = new(env);
        s = c;
      end
      "reset": begin
        od_dbg_check_reset t;
        t = new(env);
        s = t;
      end
      "hpm_user": begin
        od_dbg_check_hpm_user h;
        h = new(env, config_sel);
        s = h;
      end
      "step_loops": begin
        od_dbg_check_step_loops l;
        l = new(env);
        s = l;
      end
      "tcm": begin
        od_dbg_check_tcm m;
        m = new(env);
        s = m;
      end
      "ext": begin
        od_dbg_check_ext x;
        x = new(env);
        s = x;
      end
      "lp_inject": begin
        od_dbg_check_lp_inject l;
        l = new(env);
        s = l;
      end
      "xreset": begin
        od_dbg_check_xreset r;
        r = new(env);
        s = r;
      end
      default: begin
        env.sb.fail($sformatf("+dbg_check=%s: no such debug check", kind));
        return;
      end
    endcase
    s.run();
  endtask
endclass
