// Die monitor of one bridge: ingress, die credits, egress and XOFF

class pal_die_monitor;
  pal_env env;
  int side;
  string name;
  virtual pal_die_if vif;
  virtual pal_apb_if apb_vif;
  pal_reset_agent rst;

  // Ingress and die credits
  int outstanding[PAL_CLASSES];
  int credited_wait;
  int uncredited_wait;
  int uncredited_taken[PAL_CLASSES];
  int packet_cells[PAL_CLASSES];
  longint ingress_cycle;
  longint ingress_beats;
  bit reset_before;

  // Egress
  longint egress_beats;
  longint egress_class_beats[PAL_CLASSES];
  int model_grace;
  longint egress_rise_cycle;
  bit egress_valid_before;

  // Longest run of one class's beats on consecutive cycles
  int streak_class;
  int streak_run;
  int streak_max;

  // Beats that follow a sampled XOFF
  int xoff_follow[PAL_CLASSES];
  int xoff_follow_max;
  int xoff_follow_now;
  bit xoff_seen[PAL_CLASSES];

  function new(pal_env env, int side, string name, virtual pal_die_if vif,
               virtual pal_apb_if apb_vif, pal_reset_agent rst);
    this.env = env;
    this.side = side;
    this.name = name;
    this.vif = vif;
    this.apb_vif = apb_vif;
    this.rst = rst;
    streak_class = -1;
  endfunction

  // The bridge is in reset: open packets at its ingress are cut, and the
  // die drops the packets it was receiving
  function void on_reset();
    foreach (outstanding[c]) begin
      outstanding[c]  = 0;
      packet_cells[c] = 0;
      env.sb[side].source_cut(c);
    end
    credited_wait = 0;
    env.sb[1-side].sink_reset();
    env.update_expect(side);
  endfunction

  // Measure the longest run of a class's beats from now on, -1 to stop
  function void watch_streak(int cls);
    streak_class = cls;
    streak_run   = 0;
    if (cls >= 0) streak_max = 0;
  endfunction

  // Rise of egress valid, for the latency figure
  function void track_rise(longint cycle);
    if (vif.m_tvalid && !egress_valid_before) egress_rise_cycle = cycle;
    egress_valid_before = vif.m_tvalid;
  endfunction

  function void step(longint cycle);
    // Ports used at the first edge after a reset
    if (vif.rst_n && !reset_before && (vif.s_tvalid || apb_vif.psel))
      env.cov.hit(CP_RESET_FIRST_CYCLE);
    reset_before = vif.rst_n;

    // Die credits
    if (vif.rst_n && vif.credit_valid) begin
      if (vif.credit_class >= PAL_LOSSLESS)
        env.fail($sformatf("%s die credit for class %0d", name, vif.credit_class));
      else outstanding[vif.credit_class]++;
    end

    // Ingress
    if (vif.rst_n && vif.s_tvalid) begin
      int cls;
      bit uncredited;
      cls = vif.s_tid;
      uncredited = (cls < PAL_LOSSLESS && outstanding[cls] == 0);
      if (vif.s_tready) begin
        if (cls < PAL_LOSSLESS && !uncredited) outstanding[cls]--;
        env.sb[side].ingress(cls, vif.s_tdata, vif.s_tlast, cycle);
        ingress_cycle = cycle;
        ingress_beats++;
        credited_wait   = 0;
        uncredited_wait = 0;
        if (uncredited) begin
          uncredited_taken[cls]++;
          env.cov.hit(CP_CREDIT_ERR);
        end
        packet_cells[cls]++;
        if (vif.s_tlast) begin
          env.cov.packet(cls, packet_cells[cls]);
          packet_cells[cls] = 0;
        end
        env.update_expect(1 - side);
      end else if (uncredited) begin
        uncredited_wait++;
        if (uncredited_wait == 100) env.cov.hit(CP_CREDIT_ERR_HELD);
      end else if (cls < PAL_LOSSLESS) begin
        credited_wait++;
        if (credited_wait == 2000)
          env.fail($sformatf("%s credited class %0d beat held off for 2000 cycles", name, cls));
      end
    end

    // Egress, against the scoreboard and the cells the receiver model accepted
    if (vif.rst_n && vif.m_tvalid && vif.m_tready) begin
      int cls;
      cls = vif.m_tid;
      if (env.trace)
        $display(
            "[%0d] %s egress class %0d packet %0d cell %0d last %0d abort %0d xoff %b",
            cycle,
            name,
            cls,
            cell_id(
                vif.m_tdata
            ),
            cell_index(
                vif.m_tdata
            ),
            vif.m_tlast,
            vif.m_tuser,
            vif.m_xoff
        );
      env.sb[1-side].egress(cls, vif.m_tdata, vif.m_tlast, vif.m_tuser);
      if (vif.m_tuser) env.cov.hit(CP_ABORT_BEAT);
      else begin
        pal_side_model model;
        model = env.model[side];
        egress_beats++;
        egress_class_beats[cls]++;
        model.delivered[cls]++;
        if (model.acc_cell[cls].size() > 0) begin
          cell_t want;
          bit want_eop;
          want = model.acc_cell[cls].pop_front();
          want_eop = model.acc_eop[cls].pop_front();
          if (want != vif.m_tdata || want_eop != vif.m_tlast)
            env.fail($sformatf(
                     "%s egress class %0d cell differs from the cell the receiver model accepted",
                     name,
                     cls
                     ));
        end else if (model_grace == 0)
          env.fail($sformatf("%s egress class %0d cell the receiver model never accepted", name, cls
                   ));
      end
      env.update_expect(side);
    end
    if (model_grace > 0) model_grace--;

    // Runs of the watched class
    if (streak_class >= 0) begin
      if (vif.rst_n && vif.m_tvalid && vif.m_tready && !vif.m_tuser && vif.m_tid == streak_class)
        streak_run++;
      else streak_run = 0;
      if (streak_run > streak_max) streak_max = streak_run;
    end

    // Beats that follow a sampled XOFF
    xoff_follow_now = 0;
    foreach (xoff_follow[c]) begin
      if (vif.rst_n && vif.m_xoff[c]) begin
        if (xoff_seen[c] && vif.m_tvalid && vif.m_tready && vif.m_tid == c) begin
          xoff_follow[c]++;
          if (xoff_follow[c] == XOFF_BEATS_MAX + 1)
            env.fail($sformatf(
                     "%s egress: class %0d beat %0d after XOFF was sampled high (abort %0d, last %0d)",
                     name,
                     c,
                     xoff_follow[c],
                     vif.m_tuser,
                     vif.m_tlast
                     ));
        end
        if (xoff_follow[c] > xoff_follow_max) xoff_follow_max = xoff_follow[c];
        if (xoff_follow[c] > xoff_follow_now) xoff_follow_now = xoff_follow[c];
        if (vif.m_tvalid && !vif.m_tready && vif.m_tid == c) env.cov.hit(CP_XOFF_BACKPRESSURE);
      end else xoff_follow[c] = 0;
      xoff_seen[c] = vif.rst_n && vif.m_xoff[c];
    end
  endfunction
endclass
