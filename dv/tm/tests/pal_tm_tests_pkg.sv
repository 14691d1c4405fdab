// Traffic manager top-level tests, chosen by +test=<name>

package pal_tm_tests_pkg;

  import pal_tm_env_pkg::*;

  `include "pal_tm_regs.vh"

  `include "pal_tm_base_test.svh"
  `include "pal_tm_target_tests.svh"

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
      default: return null;
    endcase
  endfunction

endpackage
