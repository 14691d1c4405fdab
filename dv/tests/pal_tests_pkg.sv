// Top-level tests

package pal_tests_pkg;

  import pal_link_pkg::*;
  import pal_top_pkg::*;
  import pal_env_pkg::*;

  `include "pal_test_base.svh"
  `include "pal_tests_traffic.svh"
  `include "pal_tests_random.svh"
  `include "pal_tests_link.svh"
  `include "pal_tests_flow.svh"
  `include "pal_tests_regs.svh"
  `include "pal_tests_model.svh"
  `include "pal_tests_one_class.svh"
  `include "pal_tests_admission.svh"
  `include "pal_tests_retrain_at_commit.svh"

  // Test by name, null when there is none
  function automatic pal_test_base pal_make_test(string name, pal_env env);
    pal_test_smoke smoke;
    pal_test_goodput goodput;
    pal_test_latency latency;
    pal_test_errors errors;
    pal_test_retrain retrain;
    pal_test_random random;
    pal_test_reset reset;
    pal_test_credit_only_flit_lost credit_only_flit_lost;
    pal_test_nak_lost_wrap nak_lost_wrap;
    pal_test_retrain_mid_replay retrain_mid_replay;
    pal_test_be_flood_min be_flood_min;
    pal_test_credit_beyond_alloc credit_beyond_alloc;
    pal_test_window_full window_full;
    pal_test_xoff_mid_cell xoff_mid_cell;
    pal_test_xoff_beats xoff_beats;
    pal_test_init_overlap init_overlap;
    pal_test_init_xoff_hang init_xoff_hang;
    pal_test_retrain_one_way retrain_one_way;
    pal_test_dup_class_mismatch dup_class_mismatch;
    pal_test_oversize oversize;
    pal_test_credit_err credit_err;
    pal_test_lost_cells lost_cells;
    pal_test_failed failed;
    pal_test_regs regs;
    pal_test_random_init random_init;
    pal_test_model_m1_link_drop model_m1_link_drop;
    pal_test_model_m2_reset_reuse model_m2_reset_reuse;
    pal_test_model_m3_dup_ack model_m3_dup_ack;
    pal_test_model_m4_late_ack model_m4_late_ack;
    pal_test_goodput_one_class goodput_one_class;
    pal_test_xoff_one_class xoff_one_class;
    pal_test_rewinds_retrain rewinds_retrain;
    pal_test_credit_first_edge credit_first_edge;
    pal_test_link_down_irq link_down_irq;
    pal_test_init_in_active init_in_active;
    pal_test_flush_ack_range flush_ack_range;
    pal_test_reinit_in_flush reinit_in_flush;
    pal_test_coal_due coal_due;
    pal_test_fall_fields fall_fields;
    pal_test_reinit_at_init reinit_at_init;
    pal_test_admission_edges admission_edges;
    pal_test_retrain_at_commit retrain_at_commit;
    case (name)
      "smoke": begin
        smoke = new(name, env);
        return smoke;
      end
      "goodput": begin
        goodput = new(name, env);
        return goodput;
      end
      "latency": begin
        latency = new(name, env);
        return latency;
      end
      "errors": begin
        errors = new(name, env);
        return errors;
      end
      "retrain": begin
        retrain = new(name, env);
        return retrain;
      end
      "random": begin
        random = new(name, env);
        return random;
      end
      "reset_a": begin
        reset = new(name, env, 0);
        return reset;
      end
      "reset_b": begin
        reset = new(name, env, 1);
        return reset;
      end
      "credit_only_flit_lost": begin
        credit_only_flit_lost = new(name, env);
        return credit_only_flit_lost;
      end
      "nak_lost_wrap": begin
        nak_lost_wrap = new(name, env);
        return nak_lost_wrap;
      end
      "retrain_mid_replay": begin
        retrain_mid_replay = new(name, env);
        return retrain_mid_replay;
      end
      "be_flood_min": begin
        be_flood_min = new(name, env);
        return be_flood_min;
      end
      "credit_beyond_alloc": begin
        credit_beyond_alloc = new(name, env);
        return credit_beyond_alloc;
      end
      "window_full": begin
        window_full = new(name, env);
        return window_full;
      end
      "xoff_mid_cell": begin
        xoff_mid_cell = new(name, env);
        return xoff_mid_cell;
      end
      "xoff_beats": begin
        xoff_beats = new(name, env);
        return xoff_beats;
      end
      "init_overlap": begin
        init_overlap = new(name, env);
        return init_overlap;
      end
      "init_xoff_hang": begin
        init_xoff_hang = new(name, env);
        return init_xoff_hang;
      end
      "retrain_one_way": begin
        retrain_one_way = new(name, env);
        return retrain_one_way;
      end
      "dup_class_mismatch": begin
        dup_class_mismatch = new(name, env);
        return dup_class_mismatch;
      end
      "oversize": begin
        oversize = new(name, env);
        return oversize;
      end
      "credit_err": begin
        credit_err = new(name, env);
        return credit_err;
      end
      "lost_cells": begin
        lost_cells = new(name, env);
        return lost_cells;
      end
      "failed": begin
        failed = new(name, env);
        return failed;
      end
      "regs": begin
        regs = new(name, env);
        return regs;
      end
      "random_init": begin
        random_init = new(name, env);
        return random_init;
      end
      "model_m1_link_drop": begin
        model_m1_link_drop = new(name, env);
        return model_m1_link_drop;
      end
      "model_m2_reset_reuse": begin
        model_m2_reset_reuse = new(name, env);
        return model_m2_reset_reuse;
      end
      "model_m3_dup_ack": begin
        model_m3_dup_ack = new(name, env);
        return model_m3_dup_ack;
      end
      "model_m4_late_ack": begin
        model_m4_late_ack = new(name, env);
        return model_m4_late_ack;
      end
      "goodput_one_class": begin
        goodput_one_class = new(name, env, 3, 8);
        return goodput_one_class;
      end
      "goodput_one_class_be": begin
        goodput_one_class = new(name, env, 6, PAL_RST_BE_MAX);
        return goodput_one_class;
      end
      "xoff_one_class": begin
        xoff_one_class = new(name, env);
        return xoff_one_class;
      end
      "rewinds_retrain": begin
        rewinds_retrain = new(name, env);
        return rewinds_retrain;
      end
      "credit_first_edge": begin
        credit_first_edge = new(name, env);
        return credit_first_edge;
      end
      "link_down_irq": begin
        link_down_irq = new(name, env);
        return link_down_irq;
      end
      "init_in_active": begin
        init_in_active = new(name, env);
        return init_in_active;
      end
      "flush_ack_range": begin
        flush_ack_range = new(name, env);
        return flush_ack_range;
      end
      "reinit_in_flush": begin
        reinit_in_flush = new(name, env);
        return reinit_in_flush;
      end
      "coal_due": begin
        coal_due = new(name, env);
        return coal_due;
      end
      "fall_fields": begin
        fall_fields = new(name, env);
        return fall_fields;
      end
      "reinit_at_init": begin
        reinit_at_init = new(name, env);
        return reinit_at_init;
      end
      "admission_edges": begin
        admission_edges = new(name, env);
        return admission_edges;
      end
      "retrain_at_commit": begin
        retrain_at_commit = new(name, env);
        return retrain_at_commit;
      end
      default: return null;
    endcase
  endfunction

endpackage
