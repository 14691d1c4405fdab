// Traffic manager top-level tests, chosen by +test=<name>

package pal_tm_tests_pkg;

  import pal_tm_env_pkg::*;

  `include "pal_tm_regs.vh"

  `include "pal_tm_base_test.svh"
  `include "pal_tm_target_tests.svh"
  `include "pal_tm_sched_tests.svh"
  `include "pal_tm_corner_tests.svh"
  `include "pal_tm_review_tests.svh"

  function automatic tm_test tm_make_test(string name, tm_env env);
    case (name)
      "smoke": begin
        tm_test_smoke t = new(env, name);
        return t;
      end
      "latency": begin
        tm_test_latency t = new(env, name);
        return t;
      end
      "ingress_rate": begin
        tm_test_ingress_rate t = new(env, name);
        return t;
      end
      "port_rate": begin
        tm_test_port_rate t = new(env, name);
        return t;
      end
      "incast": begin
        tm_test_incast t = new(env, name);
        return t;
      end
      "dwrr": begin
        tm_test_dwrr t = new(env, name);
        return t;
      end
      "shaper": begin
        tm_test_shaper t = new(env, name);
        return t;
      end
      "pause": begin
        tm_test_pause t = new(env, name);
        return t;
      end
      "lossy_settle": begin
        tm_test_lossy_settle t = new(env, name);
        return t;
      end
      "reset_mid": begin
        tm_test_reset_mid t = new(env, name);
        return t;
      end
      "back_to_back": begin
        tm_test_back_to_back t = new(env, name);
        return t;
      end
      "xoff_ignored": begin
        tm_test_xoff_ignored t = new(env, name);
        return t;
      end
      "random": begin
        tm_test_random t = new(env, name);
        return t;
      end
      "abort": begin
        tm_test_faults t = new(env, name, PKT_ABORT);
        return t;
      end
      "oversize": begin
        tm_test_faults t = new(env, name, PKT_OVERSIZE);
        return t;
      end
      "keep_fault": begin
        tm_test_faults t = new(env, name, PKT_KEEP_FAULT);
        return t;
      end
      "tails_one_bank": begin
        tm_test_tails_one_bank t = new(env, name);
        return t;
      end
      "jumbo_xoff": begin
        tm_test_jumbo_xoff t = new(env, name);
        return t;
      end
      "xon_headroom": begin
        tm_test_xon_headroom t = new(env, name);
        return t;
      end
      default: return null;
    endcase
  endfunction

endpackage
