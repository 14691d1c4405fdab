// PHY and channel between the two bridges

class pal_phy_channel;
  typedef struct {
    bit valid;
    bit start;
    bit [511:0] data;
  } beat_t;

  pal_env env;
  virtual pal_phy_if vif[SIDES];

  // Delay line per direction, indexed by the sending side, and the delay
  // each direction is moving to
  beat_t chan[SIDES][$];
  int delay[SIDES];
  int tx_count[SIDES];
  raw_t tx_raw[SIDES];
  int rx_count[SIDES];
  raw_t rx_raw[SIDES];

  // Damage: the armed order, a burst, and the random bit error profile
  pal_chan_error armed[SIDES];
  int pick_count[SIDES];
  int burst_left[SIDES];
  pal_error_cfg profile[SIDES];
  int picked[SIDES];
  int flips[SIDES];
  int hdr_injected[SIDES];
  bit [PAL_TOTAL_W-1:0] last_total[SIDES][PAL_CLASSES];
  bit last_total_known[SIDES][PAL_CLASSES];
  longint last_pick_cycle[SIDES];

  // PHY
  int train_time;
  bit training;
  int train_left;
  int retrains;
  longint linkup_cycle;
  bit phy_hold;

  // Flit records
  longint data_start_cycle[SIDES];
  int data_start_count[SIDES];
  bit [31:0] data_start_header[SIDES];
  int rx_results[SIDES][RX_CTRL+1];
  longint tx_flits[SIDES];
  int cuts[SIDES];

  // Session tags: INIT flits and active answers sent, the peer tags each
  // side heard since the peer's last reset, the INIT_ACKs in flight with
  // whether their echo had been heard, and the echoes a side got since its
  // reset
  int init_sent[SIDES];
  bit [PAL_TAG_W-1:0] init_tag[SIDES];
  int active_acks[SIDES];
  bit tag_heard[SIDES][int];
  bit [63:0] ack_flight[SIDES][$];
  bit ack_fresh[SIDES][$];
  int echoes_since_reset[SIDES][$];
  int stale_handshakes;

  // Whether a side has sent a flit that only ACTIVE sends (a normal flit or
  // an active INIT_ACK) since the model last saw it outside ACTIVE, and the
  // INIT flits it sent after one
  bit active_sent[SIDES];
  int init_after_active[SIDES];

  // Credit entries of the normal flits each side sent, when logged
  bit log_totals[SIDES];
  longint total_cycle[SIDES][$];
  int total_class[SIDES][$];
  int total_value[SIDES][$];

  // Last data beat into B and its cycle, for the latency figure
  longint rx_data_end_cycle;
  int rx_beat_index;
  bit rx_is_data;

  function new(pal_env env, virtual pal_phy_if vif[SIDES]);
    this.env   = env;
    this.vif   = vif;
    train_time = 200;
    foreach (profile[d]) begin
      profile[d] = new();
      delay[d] = CHAN_DELAY;
      for (int k = 0; k < CHAN_DELAY - 1; k++) begin
        beat_t idle;
        idle.valid = 0;
        idle.start = 0;
        idle.data  = 0;
        chan[d].push_back(idle);
      end
    end
  endfunction

  // Arm a damage order; a burst runs beside any armed order
  function void inject(pal_chan_error order);
    if (order.kind == ERR_BURST) burst_left[order.side] = order.count;
    else begin
      armed[order.side] = order;
      pick_count[order.side] = order.count;
    end
  endfunction

  function void disarm(int side);
    armed[side] = null;
    pick_count[side] = 0;
  endfunction

  // Forget the INIT_ACK echoes that reached a side
  function void forget_echoes(int side);
    echoes_since_reset[side].delete();
  endfunction

  // Move one direction to a new delay. The line grows by an idle beat
  // ahead of a flit start and shrinks by dropping an idle beat, so no flit
  // is cut on the way.
  function void set_delay(int side, int cycles);
    delay[side] = cycles;
  endfunction

  function void adjust_delay(int d);
    if (chan[d].size() > delay[d]) begin
      for (int i = 0; i < chan[d].size(); i++)
      if (!chan[d][i].valid) begin
        chan[d].delete(i);
        break;
      end
    end else if (chan[d].size() < delay[d] && (!chan[d][0].valid || chan[d][0].start)) begin
      beat_t idle;
      idle.valid = 0;
      idle.start = 0;
      idle.data  = 0;
      chan[d].push_front(idle);
    end
  endfunction

  function bit pending(int side);
    return armed[side] != null && pick_count[side] != 0;
  endfunction

  // Pick a flit for the armed order
  function bit pick_match(int d, pal_flit f);
    pal_chan_error order;
    order = armed[d];
    case (order.pick)
      PICK_ANY: return 1;
      PICK_NORMAL: return f.is_normal();
      PICK_DATA: return !f.is_ctrl();
      PICK_NAK: return f.is_normal() && f.nak;
      PICK_CREDIT:
      if (f.is_normal()) begin
        for (int k = 0; k < 2; k++)
        if (f.cred_valid(
                k
            ) && f.cred_class(
                k
            ) == order.pick_class && last_total_known[d][order.pick_class] && f.cred_total(
                k
            ) != last_total[d][order.pick_class])
          return 1;
      end
      PICK_MIDCELL: return !f.is_ctrl() && env.model[d].tx_start_offset != 0;
      PICK_SEQ_RANGE: return !f.is_ctrl() && f.seq >= order.seq_low && f.seq <= order.seq_high;
      PICK_EOP_ROOM: return !f.is_ctrl() && env.model[d].tx_completing < PAL_EOP_W;
      PICK_INIT_ACK:
      return f.is_init() && f.cls == PAL_CTRL_INIT_ACK &&
          (order.init_active < 0 || f.cred[0][PAL_INIT_ACTIVE_BIT] == order.init_active);
      default: return 0;
    endcase
    return 0;
  endfunction

  // Damage one flit on its way from side d
  function raw_t damage(int d, pal_flit f, raw_t raw, output bit drop);
    pal_flit g;
    link_state_e receiver;
    drop = 0;
    receiver = env.model[1-d].state;
    if (armed[d] != null && pick_count[d] != 0 && pick_match(d, f)) begin
      pal_chan_error order;
      order = armed[d];
      if (pick_count[d] > 0) pick_count[d]--;
      picked[d]++;
      last_pick_cycle[d] = env.now();
      env.cov.error(order.kind, receiver);
      g = f.copy();
      case (order.kind)
        ERR_DROP: drop = 1;
        ERR_FLIP: raw[$urandom_range(8*PAL_FLIT_BYTES-1)] ^= 1'b1;
        ERR_TYPE: begin
          g.slots = 0;
          g.cls = 3'd5;
          raw = g.pack();
        end
        ERR_ACK: begin
          g.ack = env.model[1-d].tx_next + 300;
          raw   = g.pack();
        end
        ERR_CREDIT: begin
          g.cred[1] = {
            1'b1, 3'(order.credit_class), 12'(env.model[1-d].rcvd[order.credit_class] + 2000)
          };
          raw = g.pack();
        end
        ERR_CLASS: begin
          g.cls = f.cls + 1;
          raw   = g.pack();
        end
        ERR_EOP: begin
          g.eop[env.model[d].tx_completing] = 1'b1;
          raw = g.pack();
        end
        default:  ;
      endcase
      if (order.kind >= ERR_TYPE) hdr_injected[d]++;
    end
    if (profile[d].flip_rate > 0 && $urandom_range(profile[d].flip_rate - 1) == 0) begin
      raw[$urandom_range(8*PAL_FLIT_BYTES-1)] ^= 1'b1;
      flips[d]++;
      env.cov.error(ERR_FLIP, receiver);
    end
    if (burst_left[d] > 0) begin
      burst_left[d]--;
      for (int k = 0; k < 8; k++) raw[$urandom_range(8*PAL_FLIT_BYTES-1)] ^= 1'b1;
      env.cov.error(ERR_BURST, receiver);
    end
    return raw;
  endfunction

  // A flit cut short at the receive port of side s
  function void rx_cut(int s);
    env.model[s].on_cut();
    cuts[s]++;
    if (env.trace) $display("[%0d] %s receives a flit cut short", env.now(), env.side_name[s]);
  endfunction

  // An INIT or INIT_ACK from the peer reaches side s. A handshake must never
  // complete on an INIT_ACK whose echo the peer had not heard from this side
  // since this side's last reset.
  function void note_init_rx(int s, pal_flit f);
    bit fresh;
    bit found;
    fresh = 1;
    found = 0;
    tag_heard[s][f.seq] = 1;
    if (f.cls != PAL_CTRL_INIT_ACK) return;
    while (ack_flight[1-s].size() > 0 && !found) begin
      found = (ack_flight[1-s][0] == {f.cred[1], f.cred[0], f.header()});
      fresh = ack_fresh[1-s][0];
      void'(ack_flight[1-s].pop_front());
      void'(ack_fresh[1-s].pop_front());
    end
    if (env.model[s].first_init_due) echoes_since_reset[s].push_back(f.ack);
    if (found && !fresh && env.model[s].state == M_INIT && f.ack == env.model[s].own_tag) begin
      stale_handshakes++;
      env.fail($sformatf(
               "%s takes INIT_ACK(%0d, echo %0d) as its handshake, sent before %s heard tag %0d",
               env.side_name[s],
               f.seq,
               f.ack,
               env.side_name[1-s],
               f.ack
               ));
    end
  endfunction

  // Receive a whole flit at side s and note what the model made of it
  function void rx_flit(int s, raw_t raw);
    pal_flit f;
    pal_side_model model;
    rx_result_e result;
    hdr_check_e why;
    model = env.model[s];
    f = new();
    f.unpack(raw);
    if (f.crc_ok() && f.type_ok() && f.is_init()) note_init_rx(s, f);
    result = model.on_rx(f, why);
    if (env.trace)
      $display(
          "[%0d] %s receives %s: %s %s",
          env.now(),
          env.side_name[s],
          f.describe(),
          result.name(),
          why.name()
      );
    rx_results[s][result]++;
    case (result)
      RX_CRC: if (model.state == M_ACTIVE) env.cov.hit(CP_CRC_ERR);
      RX_TYPE: if (model.state == M_ACTIVE) env.cov.hit(CP_HDR_TYPE);
      RX_HDR:
      case (why)
        HC_ACK: env.cov.hit(CP_HDR_ACK);
        HC_CREDIT: env.cov.hit(CP_HDR_CREDIT);
        HC_CLASS: env.cov.hit(CP_HDR_CLASS);
        HC_EOP: env.cov.hit(CP_HDR_EOP);
        HC_ALLOC: env.cov.hit(CP_HDR_ALLOC);
        default: ;
      endcase
      RX_DUP: begin
        env.cov.hit(CP_DUP);
        if (model.part_valid && model.part_cls != f.cls) env.cov.hit(CP_DUP_OTHER_CLASS);
      end
      RX_AHEAD: env.cov.hit(CP_SEQ_AHEAD);
      RX_INIT:
      if (model.flushes_seen != model.flushes) begin
        model.flushes_seen = model.flushes;
        env.cov.hit(CP_PEER_FLUSH);
        env.note_flush_loss(s);
        env.flush_event();
      end
      default: ;
    endcase
  endfunction

  // Retrain handshake
  function void phy_step();
    for (int s = 0; s < SIDES; s++)
    // A request from a bridge that has not yet seen its first reset is its
    // random start state, not a request, so the PHY ignores it
    if (vif[s].rst_n && !env.pre_reset && vif[s].retrain_req && !vif[s].retrain_ack && !phy_hold)
    begin
      if (!training) begin
        training   = 1;
        train_left = train_time;
        retrains++;
        vif[0].link_up <= 0;
        vif[1].link_up <= 0;
        env.cov.hit(CP_RETRAIN);
        if (env.model[s].in_replay) env.cov.hit(CP_RETRAIN_IN_REPLAY);
      end
      vif[s].retrain_ack <= 1;
    end
    if (training) begin
      if (train_left == 0) begin
        training = 0;
        vif[0].retrain_ack <= 0;
        vif[1].retrain_ack <= 0;
        vif[0].link_up <= 1;
        vif[1].link_up <= 1;
        linkup_cycle = env.now() + 1;
      end else train_left--;
    end
  endfunction

  // One direction of the channel, from side d
  function void direction_step(int d);
    beat_t b;
    beat_t out;
    bit up;
    int r;
    pal_side_model model;
    up = vif[d].link_up && vif[1-d].link_up;
    r = 1 - d;
    model = env.model[d];
    if (!vif[d].rst_n) tag_heard[r].delete();
    if (!vif[r].rst_n) begin
      ack_flight[d].delete();
      ack_fresh[d].delete();
    end

    // Flit assembly and checks at the transmit port
    b.valid = up && vif[d].rst_n && vif[d].tx_valid;
    b.start = vif[d].tx_start;
    b.data  = vif[d].tx_data;
    if (vif[d].rst_n && vif[d].tx_valid && up) begin
      if (vif[d].tx_start) begin
        if (tx_count[d] != 0)
          env.fail($sformatf("%s flit start after %0d beats", env.side_name[d], tx_count[d]));
        tx_count[d] = 0;
        if (vif[d].tx_data[PAL_HDR_SLOTS_LSB+:4] != 0) begin
          data_start_cycle[d] = env.now();
          data_start_count[d]++;
          data_start_header[d] = vif[d].tx_data[31:0];
        end
      end else if (tx_count[d] == 0)
        env.fail($sformatf("%s PHY beat without a flit start", env.side_name[d]));
      tx_raw[d][512*tx_count[d]+:512] = vif[d].tx_data;
      tx_count[d]++;
    end else begin
      if (tx_count[d] != 0 && up && vif[d].rst_n)
        env.fail($sformatf(
                 "%s flit cut after %0d beats, header %08h",
                 env.side_name[d],
                 tx_count[d],
                 tx_raw[d][31:0]
                 ));
      tx_count[d] = 0;
    end
    chan[d].push_back(b);

    // Whole flit: check it, then damage it in the channel
    if (tx_count[d] == PAL_FLIT_BEATS) begin
      pal_flit f;
      raw_t raw;
      bit drop;
      int n;
      int rewinds_before;
      int wraps_before;
      f = new();
      f.unpack(tx_raw[d]);
      tx_flits[d]++;
      rewinds_before = model.rewinds;
      wraps_before   = model.rewinds_at_wrap;
      // A flit that ends as its bridge enters reset is not checked, because
      // the model has already restarted that side
      if (!env.rst[d].busy()) model.on_tx(f);
      while (model.head_slot.size() > 0) begin
        cell_t head;
        head = '0;
        head[PAL_SLOT_BITS-1:0] = model.head_slot.pop_front();
        void'(model.head_cls.pop_front());
        env.sb[d].note_sent(head);
      end
      if (env.trace) $display("[%0d] %s sends %s", env.now(), env.side_name[d], f.describe());
      if (f.is_init()) begin
        init_sent[d]++;
        init_tag[d] = f.seq;
        if (model.state != M_ACTIVE) active_sent[d] = 0;
        if (f.cls == PAL_CTRL_INIT && active_sent[d]) begin
          init_after_active[d]++;
          env.fail($sformatf("%s sends INIT after a flit that only ACTIVE sends", env.side_name[d]));
        end
        if (f.cls == PAL_CTRL_INIT_ACK) begin
          if (f.cred[0][PAL_INIT_ACTIVE_BIT]) active_acks[d]++;
          ack_flight[d].push_back({f.cred[1], f.cred[0], f.header()});
          ack_fresh[d].push_back(tag_heard[d].exists(f.ack));
        end
      end
      if (model.state != M_ACTIVE) active_sent[d] = 0;
      else if (f.is_normal() || (f.cls == PAL_CTRL_INIT_ACK && f.cred[0][PAL_INIT_ACTIVE_BIT]))
        active_sent[d] = 1;
      if (!f.is_ctrl() && f.seq == 10'd1023) env.cov.hit(CP_SEQ_WRAP);
      if (model.rewinds != rewinds_before) env.cov.hit(CP_REWIND);
      if (model.rewinds_at_wrap != wraps_before) env.cov.hit(CP_REWIND_AT_WRAP);
      raw = damage(d, f, tx_raw[d], drop);
      if (f.is_normal()) begin
        for (int k = 0; k < 2; k++)
        if (f.cred_valid(k)) begin
          last_total[d][f.cred_class(k)] = f.cred_total(k);
          last_total_known[d][f.cred_class(k)] = 1;
          if (log_totals[d]) begin
            total_cycle[d].push_back(env.now() - (PAL_FLIT_BEATS - 1));
            total_class[d].push_back(f.cred_class(k));
            total_value[d].push_back(f.cred_total(k));
          end
        end
      end
      n = chan[d].size();
      for (int k = 0; k < PAL_FLIT_BEATS; k++) begin
        chan[d][n-PAL_FLIT_BEATS+k].data = raw[512*k+:512];
        if (drop) chan[d][n-PAL_FLIT_BEATS+k].valid = 0;
      end
      tx_count[d] = 0;
    end

    // Delay line; beats in flight are lost while the link is down
    if (!up) for (int i = 0; i < chan[d].size(); i++) chan[d][i].valid = 0;
    adjust_delay(d);
    out = chan[d].pop_front();
    vif[r].rx_valid <= out.valid && vif[r].link_up;
    vif[r].rx_start <= out.valid && out.start;
    vif[r].rx_data  <= out.data;

    // Receiver model sees what the receiving port will sample
    if (!vif[r].rst_n) rx_count[r] = 0;
    else if (out.valid && vif[r].link_up) begin
      if (out.start) begin
        if (rx_count[r] > 0) rx_cut(r);
        rx_count[r] = 0;
      end
      if (out.start || rx_count[r] > 0) begin
        rx_raw[r][512*rx_count[r]+:512] = out.data;
        rx_count[r]++;
      end
      if (rx_count[r] == PAL_FLIT_BEATS) begin
        rx_flit(r, rx_raw[r]);
        rx_count[r] = 0;
      end
    end else begin
      if (rx_count[r] > 0) rx_cut(r);
      rx_count[r] = 0;
    end
  endfunction

  // Last beat of a data flit into B, as B samples it
  function void latency_step();
    if (vif[1].rx_valid && vif[1].rst_n) begin
      if (vif[1].rx_start) begin
        rx_beat_index = 0;
        rx_is_data = (vif[1].rx_data[PAL_HDR_SLOTS_LSB+:4] != 0);
      end else rx_beat_index++;
      if (rx_beat_index == PAL_FLIT_BEATS - 1 && rx_is_data) rx_data_end_cycle = env.now();
    end
  endfunction

  task run();
    forever begin
      @(posedge vif[0].clk);
      latency_step();
      phy_step();
      if (!env.pre_reset)
        for (int s = 0; s < SIDES; s++)
        env.model[s].tick(!vif[s].rst_n, vif[s].link_up, vif[s].retrain_req);
      env.flush_step();
      for (int d = 0; d < SIDES; d++) direction_step(d);
    end
  endtask

  // Drop the link at both ends without a request
  task link_loss(int length);
    phy_hold = 1;
    @(posedge vif[0].clk);
    vif[0].link_up <= 0;
    vif[1].link_up <= 0;
    env.cov.hit(CP_LINK_LOSS);
    repeat (length) @(posedge vif[0].clk);
    vif[0].link_up <= 1;
    vif[1].link_up <= 1;
    linkup_cycle = env.now() + 1;
    phy_hold = 0;
  endtask

  // Raise or drop the link at both ends
  function void set_link(bit up);
    vif[0].link_up <= up;
    vif[1].link_up <= up;
  endfunction
endclass
