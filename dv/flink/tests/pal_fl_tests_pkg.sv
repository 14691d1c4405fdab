// Flit link top-level tests, chosen by +test=<name>

package pal_fl_tests_pkg;

  import pal_fl_ref_pkg::*;
  import pal_fl_env_pkg::*;

  `include "pal_fl_regs.vh"

  `include "pal_fl_base_test.svh"
  `include "pal_fl_target_tests.svh"
  `include "pal_fl_corner_tests.svh"
  `include "pal_fl_review_tests.svh"
  `include "pal_fl_model_tests.svh"
  `include "pal_fl_linkup_tests.svh"
  `include "pal_fl_fall_tests.svh"
  `include "pal_fl_flush_tests.svh"
  `include "pal_fl_bind_tests.svh"

  function automatic fl_test fl_make_test(string name, fl_env env);
    case (name)
      "smoke": begin
        fl_test_smoke t = new(env, name);
        return t;
      end
      "fl_random_init": begin
        fl_test_random_init t = new(env, name);
        return t;
      end
      "regs": begin
        fl_test_regs t = new(env, name);
        return t;
      end
      "goodput": begin
        fl_test_goodput t = new(env, name);
        return t;
      end
      "correctable": begin
        fl_test_correctable t = new(env, name);
        return t;
      end
      "uncorrectable": begin
        fl_test_uncorrectable t = new(env, name);
        return t;
      end
      "latency": begin
        fl_test_latency t = new(env, name);
        return t;
      end
      "retrain": begin
        fl_test_retrain t = new(env, name);
        return t;
      end
      "rpl_corrupt": begin
        fl_test_rpl_corrupt t = new(env, name);
        return t;
      end
      "nak_lost_wrap": begin
        fl_test_nak_lost_wrap t = new(env, name);
        return t;
      end
      "holes3": begin
        fl_test_holes3 t = new(env, name);
        return t;
      end
      "nakq_overflow": begin
        fl_test_nakq_overflow t = new(env, name);
        return t;
      end
      "ed_128": begin
        fl_test_ed_128 t = new(env, name);
        return t;
      end
      "retrain_mid_replay": begin
        fl_test_retrain_mid_replay t = new(env, name);
        return t;
      end
      "burst_25_26": begin
        fl_test_burst_25_26 t = new(env, name);
        return t;
      end
      "hdr_impossible": begin
        fl_test_hdr_impossible t = new(env, name);
        return t;
      end
      "tlast_early", "tlast_late": begin
        fl_test_tlast t = new(env, name);
        return t;
      end
      "peer_reset": begin
        fl_test_peer_reset t = new(env, name);
        return t;
      end
      "pause_w1", "pause_w128": begin
        fl_test_pause t = new(env, name);
        return t;
      end
      "peer_reset_inits": begin
        fl_test_peer_reset_inits t = new(env, name);
        return t;
      end
      "reset_mid_flit": begin
        fl_test_reset_mid_flit t = new(env, name);
        return t;
      end
      "retrain_resume": begin
        fl_test_retrain_resume t = new(env, name);
        return t;
      end
      "one_way_failed": begin
        fl_test_one_way_failed t = new(env, name);
        return t;
      end
      "reset_a", "reset_b": begin
        fl_test_reset_one t = new(env, name);
        return t;
      end
      "fl_model_m1_ack_passes_goback": begin
        fl_test_m1 t = new(env, name);
        return t;
      end
      "fl_model_m2_ack_passes_range": begin
        fl_test_m2 t = new(env, name);
        return t;
      end
      "fl_model_m3_goback_nothing_missing": begin
        fl_test_m3 t = new(env, name);
        return t;
      end
      "fl_model_m4_lost_nak_no_held_flit": begin
        fl_test_m4 t = new(env, name);
        return t;
      end
      "fl_model_p1_bypass_moves_e", "fl_model_p2_read_meets_write",
          "fl_model_p3_bypass_behind_delivery": begin
        fl_test_p t = new(env, name);
        return t;
      end
      "nakq_retrain": begin
        fl_test_nakq_retrain t = new(env, name);
        return t;
      end
      "retrain_ack_progress": begin
        fl_test_retrain_ack_progress t = new(env, name);
        return t;
      end
      "fall_nak_ack": begin
        fl_test_fall_nak_ack t = new(env, name);
        return t;
      end
      "fall_ack_muted": begin
        fl_test_fall_ack_muted t = new(env, name);
        return t;
      end
      "reinit_peer_init": begin
        fl_test_reinit_peer_init t = new(env, name);
        return t;
      end
      "retrain_ack_short": begin
        fl_test_retrain_ack t = new(env, name);
        return t;
      end
      "retrain_ack_limit0": begin
        fl_test_retrain_ack_limit0 t = new(env, name);
        return t;
      end
      "retrain_ack_request": begin
        fl_test_retrain_ack_request t = new(env, name);
        return t;
      end
      "retrain_after_flush": begin
        fl_test_retrain_after_flush t = new(env, name);
        return t;
      end
      "retrain_flush_sweep": begin
        fl_test_retrain_flush_sweep t = new(env, name);
        return t;
      end
      "retrain_at_bind": begin
        fl_test_retrain_at_bind t = new(env, name);
        return t;
      end
      "random": begin
        fl_test_random t = new(env, name);
        return t;
      end
      default: return null;
    endcase
  endfunction

endpackage
