// Constrained-random test

// Choices of one phase of the random test
class pal_random_phase;
  rand err_kind_e kind;
  rand int burst_side;
  rand bit retune;

  constraint c_kind {kind inside {ERR_BURST, ERR_TYPE, ERR_ACK, ERR_CLASS, ERR_EOP, ERR_CREDIT};}
  constraint c_side {burst_side inside {[0 : SIDES - 1]};}
  constraint c_retune {
    retune dist {
      1 := 1,
      0 := 3
    };
  }
endclass

// Phases of random rates, lengths, backpressure, XOFF, bit errors, bursts
// and every kind of header damage, with QUANTUM, ALPHA and REPLAY_TIMER
// changed within their ranges
class pal_test_random extends pal_test_base;
  localparam int PHASES = 12;

  // Damage kinds in turn, so that every header check is reached
  err_kind_e kinds[6] = '{ERR_BURST, ERR_TYPE, ERR_ACK, ERR_CLASS, ERR_EOP, ERR_CREDIT};

  function new(string name, pal_env env);
    super.new(name, env);
    need = '{CP_CRC_ERR, CP_HDR_TYPE, CP_HDR_ACK, CP_HDR_CLASS, CP_HDR_EOP, CP_HDR_CREDIT};
  endfunction

  // Load, backpressure, XOFF and bit errors of one side
  function void draw_side(int s);
    pal_traffic_cfg traffic;
    pal_sink_cfg sink;
    pal_error_cfg profile;
    traffic = env.drv[s].traffic;
    sink = env.drv[s].sink;
    profile = env.chan.profile[s];
    traffic.free_all();
    traffic.c_gap_default.constraint_mode(0);
    traffic.c_spread.constraint_mode(1);
    if (!traffic.randomize()) fail("traffic failed to randomize");
    traffic.c_spread.constraint_mode(0);
    sink.c_ready_default.constraint_mode(0);
    sink.c_xoff_default.constraint_mode(0);
    sink.c_spread.constraint_mode(1);
    if (!sink.randomize() with {xoff_mode == XOFF_HOLD;}) fail("sink failed to randomize");
    sink.c_spread.constraint_mode(0);
    env.drv[s].apply_sink();
    profile.c_rate_default.constraint_mode(0);
    profile.c_spread.constraint_mode(1);
    if (!profile.randomize()) fail("error profile failed to randomize");
    profile.c_spread.constraint_mode(0);
    progress(
        $sformatf(
        "%s: %s; %s; %s", env.side_name[s], traffic.describe(), sink.describe(), profile.describe()
        ));
  endfunction

  // Damage order of one phase
  function void draw_damage(pal_random_phase phase);
    pal_chan_error order;
    err_kind_e what;
    int from;
    order = new();
    what  = phase.kind;
    from  = phase.burst_side;
    case (what)
      ERR_BURST:
      if (!order.randomize() with {
            kind == ERR_BURST;
            side == from;
            count == 3;
          })
        fail("burst failed to randomize");
      ERR_TYPE, ERR_CLASS, ERR_EOP:
      if (!order.randomize() with {
            kind == what;
            side == 0;
            count == 2;
          })
        fail("header damage failed to randomize");
      default:
      if (!order.randomize() with {
            kind == what;
            side == 1;
            count == 2;
          })
        fail("header damage failed to randomize");
    endcase
    progress(order.describe());
    env.chan.inject(order);
  endfunction

  // QUANTUM and ALPHA of A and REPLAY_TIMER of B within their ranges
  task retune();
    pal_reg_cfg regs_a;
    pal_reg_cfg regs_b;
    regs_a = env.regs[0];
    regs_b = env.regs[1];
    regs_a.c_default_quantum.constraint_mode(0);
    regs_a.c_default_alpha.constraint_mode(0);
    if (!regs_a.randomize() with {
          foreach (quantum[c])
          quantum[c] inside {[1 : 31]};
        })
      fail("registers of A failed to randomize");
    regs_b.c_default_replay_timer.constraint_mode(0);
    if (!regs_b.randomize() with {replay_timer inside {[200 : 999]};})
      fail("registers of B failed to randomize");
    progress($sformatf(
             "QUANTUM %p and ALPHA %p at A, REPLAY_TIMER %0d at B",
             regs_a.quantum,
             regs_a.alpha,
             regs_b.replay_timer
             ));
    env.apply_regs(0);
    env.apply_regs(1);
  endtask

  virtual task body();
    pal_random_phase phase;
    phase = new();
    for (int k = 0; k < PHASES; k++) begin
      err_kind_e what;
      what = kinds[k%6];
      for (int s = 0; s < SIDES; s++) draw_side(s);
      if (!phase.randomize() with {kind == what;}) fail("phase failed to randomize");
      progress($sformatf("phase %0d, damage %s", k, phase.kind.name()));
      draw_damage(phase);
      if (phase.retune) retune();
      cycles(1500);
      for (int s = 0; s < SIDES; s++) begin
        xoff(s, 0);
        bit_errors(s, 0);
        clear_damage(s);
      end
      cycles(300);
    end
    drain();
  endtask
endclass
