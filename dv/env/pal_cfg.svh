// Configuration objects

// Offered load of one die source
class pal_traffic_cfg;
  rand int rate[PAL_CLASSES];
  rand int len_max[PAL_CLASSES];
  rand int gap_max;
  rand bit uncredited[PAL_CLASSES];

  // Classes a draw may change, and whether it may change the credit
  // behaviour; everything else keeps its value
  bit free_class[PAL_CLASSES];
  bit free_credit;
  int held_rate[PAL_CLASSES];
  int held_len[PAL_CLASSES];
  bit held_uncredited[PAL_CLASSES];

  constraint c_range {
    foreach (rate[c]) {
      rate[c] inside {[0 : 100]};
      len_max[c] inside {[1 : 32]};
    }
  }

  // Spread of a free draw. Verilator draws the bucket of a dist before it
  // solves, so a dist and a pinned value can clash: the block is off while
  // a test pins values.
  constraint c_spread {
    foreach (rate[c]) {
      rate[c] dist {
        0 := 10,
        [1 : 49] :/ 30,
        [50 : 99] :/ 45,
        100 := 15
      };
      len_max[c] dist {
        1 := 10,
        [2 : 4] :/ 40,
        [5 : 9] :/ 40,
        [10 : 32] :/ 10
      };
    }
  }
  constraint c_gap {gap_max inside {[0 : 8]};}
  constraint c_gap_default {soft gap_max == 0;}
  constraint c_credit {
    foreach (uncredited[c]) {
      c >= PAL_LOSSLESS -> uncredited[c] == 0;
      !free_credit -> uncredited[c] == held_uncredited[c];
    }
  }
  constraint c_keep {
    foreach (rate[c]) {
      !free_class[c] -> rate[c] == held_rate[c];
      !free_class[c] -> len_max[c] == held_len[c];
    }
  }

  function new();
    foreach (rate[c]) begin
      rate[c] = 0;
      len_max[c] = 4;
      uncredited[c] = 0;
    end
    gap_max = 0;
    free_all();
    c_spread.constraint_mode(0);
  endfunction

  // Let the next draw change every class, or only one
  function void free_all();
    foreach (free_class[c]) free_class[c] = 1;
  endfunction

  function void free_only(int cls);
    foreach (free_class[c]) free_class[c] = (c == cls);
  endfunction

  function void pre_randomize();
    held_rate = rate;
    held_len = len_max;
    held_uncredited = uncredited;
  endfunction

  function string describe();
    string text;
    text = "";
    foreach (rate[c]) text = {text, $sformatf(" %0d:%0d%%/%0d", c, rate[c], len_max[c])};
    return {"load", text, $sformatf(", gap up to %0d", gap_max)};
  endfunction
endclass

// Egress backpressure and XOFF of one die sink
class pal_sink_cfg;
  rand int ready_pct;
  rand xoff_mode_e xoff_mode;
  rand bit [7:0] xoff_hold;
  rand bit [7:0] xoff_classes;
  rand int period_min;
  rand int period_max;

  constraint c_ready {ready_pct inside {[1 : 100]};}
  constraint c_ready_default {soft ready_pct == 100;}

  // Spread of a free draw, off while a test pins values
  constraint c_spread {
    ready_pct dist {
      100 := 1,
      [50 : 99] :/ 3
    };
    xoff_hold dist {
      8'h00 := 3,
      [8'h01 : 8'hFF] :/ 1
    };
  }
  constraint c_xoff {
    xoff_mode == XOFF_TOGGLE -> xoff_classes != 0;
    period_min inside {[1 : 1000]};
    period_max inside {[1 : 1000]};
    period_min <= period_max;
  }
  constraint c_xoff_default {
    soft xoff_mode == XOFF_HOLD;
    soft xoff_hold == 0;
    soft xoff_classes == 8'hFF;
    soft period_min == 10;
    soft period_max == 40;
  }

  function new();
    c_spread.constraint_mode(0);
    ready_pct = 100;
    xoff_mode = XOFF_HOLD;
    xoff_hold = 0;
    xoff_classes = 8'hFF;
    period_min = 10;
    period_max = 40;
  endfunction

  function string describe();
    if (xoff_mode == XOFF_TOGGLE)
      return $sformatf(
          "ready %0d%%, XOFF on classes %b every %0d to %0d cycles",
          ready_pct,
          xoff_classes,
          period_min,
          period_max
      );
    return $sformatf("ready %0d%%, XOFF %b", ready_pct, xoff_hold);
  endfunction
endclass

// Random damage in one direction of the channel
class pal_error_cfg;
  rand int flip_rate;

  constraint c_rate {flip_rate == 0 || flip_rate inside {[10 : 1000]};}
  constraint c_rate_default {soft flip_rate == 0;}

  // Spread of a free draw, off while a test pins the rate
  constraint c_spread {
    flip_rate dist {
      0 := 1,
      [50 : 199] :/ 1
    };
  }

  function new();
    c_spread.constraint_mode(0);
    flip_rate = 0;
  endfunction

  function string describe();
    if (flip_rate == 0) return "no random bit errors";
    return $sformatf("one flit in %0d with a bit error", flip_rate);
  endfunction
endclass

// Register settings of one bridge, within the ranges the bridge accepts
class pal_reg_cfg;
  rand int be_max;
  rand int window;
  rand int replay_timer;
  rand int coal_bound;
  rand int refresh;
  rand int replay_thresh;
  rand int retrain_limit;
  rand int retrain_timeout;
  rand int irq_enable;
  rand int minimum[PAL_CLASSES];
  rand int alpha[PAL_CLASSES];
  rand int credit_cap[PAL_CLASSES];
  rand int quantum[PAL_CLASSES];
  rand int rx_alloc[PAL_CLASSES];
  rand int credit_limit[PAL_CLASSES];

  constraint c_ranges {
    be_max inside {[1 : 2048]};
    window inside {[1 : PAL_WINDOW_MAX]};
    replay_timer inside {[0 : 65535]};
    coal_bound inside {[0 : 65535]};
    refresh inside {[1 : 65535]};
    replay_thresh inside {[0 : 255]};
    retrain_limit inside {[0 : 255]};
    retrain_timeout inside {[1 : 20'hF_FFFF]};
    irq_enable inside {[0 : 31]};
    foreach (minimum[c]) {
      minimum[c] inside {[0 : 2048]};
      alpha[c] inside {[0 : 7]};
      credit_cap[c] inside {[0 : 4095]};
      quantum[c] inside {[1 : 255]};
      rx_alloc[c] inside {[0 : 1024]};
      credit_limit[c] inside {[0 : 1024]};
    }
    rx_alloc.sum() <= 1024;
  }

  // Reset values unless a test asks otherwise
  constraint c_default {
    soft be_max == PAL_RST_BE_MAX;
    soft window == PAL_RST_WINDOW;
    soft coal_bound == PAL_RST_COAL_BOUND;
    soft refresh == PAL_RST_REFRESH;
    soft replay_thresh == PAL_RST_REPLAY_THRESH;
    soft retrain_limit == PAL_RST_RETRAIN_LIMIT;
    soft retrain_timeout == PAL_RST_RETRAIN_TIMEOUT;
    soft irq_enable == 0;
    foreach (minimum[c]) {
      soft minimum[c] == PAL_RST_MIN;
      soft credit_cap[c] == PAL_RST_CREDIT_CAP;
      soft rx_alloc[c] == PAL_RST_RX_ALLOC;
      soft credit_limit[c] == PAL_RST_CREDIT_LIMIT;
    }
  }
  constraint c_default_replay_timer {soft replay_timer == PAL_RST_REPLAY_TIMER;}
  constraint c_default_quantum {foreach (quantum[c]) soft quantum[c] == PAL_RST_QUANTUM;}
  constraint c_default_alpha {foreach (alpha[c]) soft alpha[c] == PAL_RST_ALPHA;}

  function new();
    reset_values();
  endfunction

  function void reset_values();
    be_max = PAL_RST_BE_MAX;
    window = PAL_RST_WINDOW;
    replay_timer = PAL_RST_REPLAY_TIMER;
    coal_bound = PAL_RST_COAL_BOUND;
    refresh = PAL_RST_REFRESH;
    replay_thresh = PAL_RST_REPLAY_THRESH;
    retrain_limit = PAL_RST_RETRAIN_LIMIT;
    retrain_timeout = PAL_RST_RETRAIN_TIMEOUT;
    irq_enable = 0;
    foreach (minimum[c]) begin
      minimum[c] = PAL_RST_MIN;
      alpha[c] = PAL_RST_ALPHA;
      credit_cap[c] = PAL_RST_CREDIT_CAP;
      quantum[c] = PAL_RST_QUANTUM;
      rx_alloc[c] = PAL_RST_RX_ALLOC;
      credit_limit[c] = PAL_RST_CREDIT_LIMIT;
    end
  endfunction

  function pal_reg_cfg copy();
    pal_reg_cfg other = new();
    other.be_max = be_max;
    other.window = window;
    other.replay_timer = replay_timer;
    other.coal_bound = coal_bound;
    other.refresh = refresh;
    other.replay_thresh = replay_thresh;
    other.retrain_limit = retrain_limit;
    other.retrain_timeout = retrain_timeout;
    other.irq_enable = irq_enable;
    other.minimum = minimum;
    other.alpha = alpha;
    other.credit_cap = credit_cap;
    other.quantum = quantum;
    other.rx_alloc = rx_alloc;
    other.credit_limit = credit_limit;
    return other;
  endfunction
endclass
