// PHY, channel and wire checker

typedef enum int {
  MATCH_ANY,
  MATCH_DATA,
  MATCH_SEQ,
  MATCH_REPLAY_OF,
  MATCH_NAK,
  MATCH_CTRL,
  MATCH_INIT
} match_e;

// A directed channel fault: act on matching flits of one direction
class fl_pick;
  match_e match;
  int seq;
  int skip;
  int count;
  fl_chan_err err;
  int acted;
  int hit_seq;

  function new(match_e match, int seq, int count, err_kind_e kind, int skip = 0);
    this.match = match;
    this.seq = seq;
    this.count = count;
    this.skip = skip;
    err = new();
    err.kind = kind;
    err.lanes = 4'b0001;
    err.cut_beat = 2;
  endfunction
endclass

typedef struct {
  bit valid;
  bit start;
  bit [511:0] data;
} beat_t;

// A whole flit seen at a transmit port, by the cycle of its first beat
typedef struct {
  longint start;
  hdr_t hdr;
} sent_t;

class fl_phy;
  localparam int CHAN_DELAY = 48;

  virtual pal_fl_if vif[2];
  fl_model model;
  fl_cov cov;
  fl_cfg cfg;

  beat_t chan[2][$];
  beat_t inject[2][$];
  fl_pick picks[2][$];
  bit random_errors;
  int delay;

  // Transmit and receive framing per port
  int tx_n[2];
  bit [2047:0] tx_flit[2];
  longint tx_start[2];
  int rx_n[2];
  bit [2047:0] rx_flit[2];
  bit rx_in_reset[2];
  bit ack_seen[2];
  bit req_seen[2];

  // Link and training
  bit link;
  bit training;
  int train_left;
  int train_len;
  int force_down;
  bit hold_down;
  longint linkup_cycle;
  longint linkdown_cycle;
  int retrains;

  // Statistics
  longint flits[2];
  longint data_flits[2];
  longint ctrl_flits[2];
  longint replays[2];
  longint damaged[2];
  longint last_start[2];
  longint last_data_start[2];
  longint last_ctrl_start[2];
  longint init_flits[2];
  longint rx_data_last[2];
  longint first_data_after_up[2];
  longint first_replay_after_up[2];
  bit first_after_up_replay[2];
  bit [9:0] first_seq_after_up[2];
  int seen_seq[2][1024];
  int snak_first[2][1024];
  bit [9:0] tx_next[2];
  bit cur_replay[2];

  // Header and cycle of the last whole flit at each port, for tests that
  // act on a given flit
  hdr_t tx_hdr[2];
  longint tx_hdr_cycle[2];
  longint tx_hdr_start[2];
  hdr_t rx_hdr[2];
  longint rx_hdr_cycle[2];
  longint nak_flits[2];

  // Every whole flit sent at each port, for tests that look back
  sent_t sent[2][$];

  function new(virtual pal_fl_if va, virtual pal_fl_if vb, fl_model model, fl_cov cov, fl_cfg cfg);
    vif[0] = va;
    vif[1] = vb;
    this.model = model;
    this.cov = cov;
    this.cfg = cfg;
    set_delay(CHAN_DELAY);
    // The link comes up after the first reset
    link = 0;
    hold_down = 1;
    train_len = 200;
  endfunction

  // Start values of the PHY inputs
  function void init_ports();
    for (int s = 0; s < 2; s++) begin
      vif[s].rx_valid = 0;
      vif[s].rx_start = 0;
      vif[s].rx_data = '0;
      vif[s].link_up = link;
      vif[s].retrain_ack = 0;
    end
  endfunction

  // Set the channel delay, only while the channel is idle before the first
  // reset, because the beats in flight are dropped
  function void set_delay(int cycles);
    delay = cycles;
    for (int d = 0; d < 2; d++) begin
      chan[d].delete();
      for (int i = 0; i < cycles - 1; i++) chan[d].push_back('{0, 0, '0});
    end
  endfunction

  function void add_pick(int d, fl_pick p);
    picks[d].push_back(p);
  endfunction

  // Drop the link at both ends without a request
  function void link_drop(int cycles);
    force_down = cycles;
  endfunction

  // Does flit f of direction d match pick p
  function bit pick_matches(int d, fl_pick p, flit_t f);
    hdr_t h;
    h = flit_hdr(f);
    case (p.match)
      MATCH_ANY: return 1;
      MATCH_DATA: return h.ftype == PAL_FL_TYPE_DATA;
      MATCH_SEQ: return h.ftype == PAL_FL_TYPE_DATA && h.seq == p.seq;
      MATCH_REPLAY_OF: return h.ftype == PAL_FL_TYPE_DATA && h.seq == p.seq && cur_replay[d];
      MATCH_NAK: return h.ftype <= PAL_FL_TYPE_CTRL && h.nak != PAL_FL_NAK_NONE;
      MATCH_CTRL: return h.ftype == PAL_FL_TYPE_CTRL;
      default: return h.ftype == PAL_FL_TYPE_INIT || h.ftype == PAL_FL_TYPE_INIT_ACK;
    endcase
  endfunction

  // Damage for one whole flit: directed picks first, then random errors
  function flit_t damage(int d, flit_t f, output bit drop, output int cut);
    fl_chan_err e;
    hdr_t h;
    h = flit_hdr(f);
    drop = 0;
    cut = 0;
    e = null;
    for (int i = 0; i < picks[d].size(); i++) begin
      fl_pick p;
      p = picks[d][i];
      if (p.acted < p.count && pick_matches(d, p, f)) begin
        if (p.skip > 0) p.skip--;
        else begin
          p.acted++;
          p.hit_seq = h.seq;
          e = p.err;
          if (p.match == MATCH_REPLAY_OF) cov.hit(CP_REPLAY_CORRUPTED);
          break;
        end
      end
    end
    if (e == null && random_errors && cfg.err_one_in[d] > 0 && $urandom_range(
            cfg.err_one_in[d] - 1
        ) == 0) begin
      e = new();
      e.draw();
      case (cfg.profile[d])
        PROFILE_CORRECTABLE: e.kind = ERR_BITS;
        PROFILE_UNCORR: e.kind = ERR_UNCORR;
        PROFILE_NONE: e.kind = ERR_NONE;
        default: ;
      endcase
    end
    if (e == null || e.kind == ERR_NONE) return f;
    damaged[d]++;
    cov.cg_err.sample(e.kind, e.burst_len);
    if (e.kind == ERR_DROP) cov.hit(CP_DROP);
    return e.apply(f, drop, cut);
  endfunction

  // Rules every flit on the wire keeps, checked with zlib and the
  // reference Reed-Solomon encoder
  function void check_wire(int d, flit_t f);
    hdr_t  h;
    flit_t want;
    h = flit_hdr(f);
    want = rs_encode(f);
    if (f[8*PAL_FL_CRC_BYTE+:32] != crc_of(f))
      model.fail(d, $sformatf("CRC field %08h, zlib gives %08h", f[8*PAL_FL_CRC_BYTE+:32], crc_of(f)
                 ));
    if (f[8*PAL_FL_PAR_BYTE+:64] != want[8*PAL_FL_PAR_BYTE+:64])
      model.fail(d, $sformatf(
                 "parity bytes %016h, the code gives %016h",
                 f[8*PAL_FL_PAR_BYTE+:64],
                 want[8*PAL_FL_PAR_BYTE+:64]
                 ));
    if (h.ftype > PAL_FL_TYPE_INIT_ACK) model.fail(d, $sformatf("flit type %0d sent", h.ftype));
    if (h.rsvd != 0) model.fail(d, "reserved header bits sent non-zero");
    if (h.ftype != PAL_FL_TYPE_DATA && f[PAL_FL_PAYLOAD_BYTES*8-1:0] != 0)
      model.fail(d, "payload not zero in a flit that is not data");
    if (h.ftype == PAL_FL_TYPE_INIT || h.ftype == PAL_FL_TYPE_INIT_ACK) begin
      if (h.ack != 0 || h.nak != 0 || h.nak_first != 0 || h.nak_cnt != 0)
        model.fail(d, "INIT or INIT_ACK with ack or NAK fields set");
      if (h.ftype == PAL_FL_TYPE_INIT && (h.seq != 0 || h.echo != 0))
        model.fail(d, "INIT with SEQ or ECHO set");
      if (h.ftype == PAL_FL_TYPE_INIT_ACK && h.seq[9:1] != 0)
        model.fail(d, "INIT_ACK with SEQ bits 9:1 set");
    end else begin
      if (h.tag != 0 || h.echo != 0) model.fail(d, "data or control flit with TAG or ECHO set");
      case (h.nak)
        PAL_FL_NAK_NONE:
        if (h.nak_first != 0 || h.nak_cnt != 0) model.fail(d, "NAK fields set without a NAK");
        PAL_FL_NAK_SEL: if (h.nak_cnt == 0) model.fail(d, "selective NAK with count 0");
        PAL_FL_NAK_GOBACK:
        if (h.nak_cnt != 0 || h.nak_first != h.ack + 10'd1)
          model.fail(d, $sformatf(
                     "go-back NAK first %0d count %0d with ack %0d", h.nak_first, h.nak_cnt, h.ack
                     ));
        default: model.fail(d, "NAK kind 3 sent");
      endcase
    end
  endfunction

  // Statistics and cover points of a transmitted flit
  function void note_tx(int d, flit_t f, longint start);
    hdr_t h;
    h = flit_hdr(f);
    flits[d]++;
    last_start[d] = start;
    if (h.ftype == PAL_FL_TYPE_CTRL) begin
      ctrl_flits[d]++;
      last_ctrl_start[d] = start;
    end
    if (h.ftype == PAL_FL_TYPE_INIT || h.ftype == PAL_FL_TYPE_INIT_ACK) init_flits[d]++;
    if (h.ftype == PAL_FL_TYPE_DATA) begin
      data_flits[d]++;
      last_data_start[d] = start;
      seen_seq[d][h.seq]++;
      // A number up to 128 behind the next new one is a replay; anything
      // else starts a new numbering after a flush or reset
      cur_replay[d] = h.seq != tx_next[d] && ((tx_next[d] - h.seq) & 10'h3FF) <= 128;
      if (!cur_replay[d]) tx_next[d] = h.seq + 10'd1;
      else replays[d]++;
      // A flit whose first beat meets the link-up edge was started at the
      // edge that sampled the link low, before the block was back in ACTIVE
      if (first_data_after_up[d] < 0 && start > linkup_cycle) begin
        first_data_after_up[d]   = start;
        first_after_up_replay[d] = cur_replay[d];
        first_seq_after_up[d]    = h.seq;
      end
      if (first_replay_after_up[d] < 0 && start > linkup_cycle && cur_replay[d])
        first_replay_after_up[d] = start;
      if (h.seq == 10'd1023) cov.hit(CP_SEQ_WRAP);
    end
    if (h.ftype <= PAL_FL_TYPE_CTRL) begin
      if (h.nak != PAL_FL_NAK_NONE) nak_flits[d]++;
      if (h.nak == PAL_FL_NAK_SEL) begin
        snak_first[d][h.nak_first]++;
        if (snak_first[d][h.nak_first] > 1) cov.hit(CP_HOLE_TIMER);
        if (snak_first[d][h.nak_first] > 1 && h.nak_first >= 10'd1000) cov.hit(CP_HOLE_TIMER_WRAP);
        cov.hit(CP_SNAK_SENT);
        if (h.nak_cnt > 1) cov.hit(CP_SNAK_RANGE);
      end
      if (h.nak == PAL_FL_NAK_GOBACK) cov.hit(CP_GNAK_SENT);
    end
  endfunction

  // One clock edge
  function void tick(longint now);
    bit up_next;

    // Retrain handshake, as the bridge's PHY does it
    for (int s = 0; s < 2; s++) begin
      bit req;
      req = vif[s].rst_n === 1'b1 && vif[s].retrain_req === 1'b1;
      if (ack_seen[s] && req && req_seen[s])
        model.fail(s, "phy_retrain_req still high in the cycle after phy_retrain_ack was sampled");
      if (req && !req_seen[s]) begin
        if (tx_n[s] != 0) model.fail(s, "phy_retrain_req raised with a flit on the wire");
        model.post_req(s, now);
      end
      if (req && vif[s].retrain_ack !== 1'b1 && !ack_seen[s]) begin
        if (!training) begin
          training   = 1;
          train_left = train_len;
          retrains++;
          cov.hit(CP_RETRAIN);
        end
        vif[s].retrain_ack <= 1'b1;
      end
      ack_seen[s] = vif[s].retrain_ack === 1'b1;
      req_seen[s] = req;
    end
    up_next = 1;
    if (training) begin
      if (train_left == 0) begin
        training = 0;
        vif[0].retrain_ack <= 1'b0;
        vif[1].retrain_ack <= 1'b0;
      end else begin
        train_left--;
        up_next = 0;
      end
    end
    if (force_down > 0) begin
      if (link) cov.hit(CP_LINK_LOSS);
      up_next = 0;
      force_down--;
    end
    if (hold_down) up_next = 0;
    if (up_next != link) begin
      if (up_next) begin
        linkup_cycle = now + 1;
        first_data_after_up = '{-1, -1};
        first_replay_after_up = '{-1, -1};
      end else linkdown_cycle = now + 1;
      model.post_link(up_next, now + 1);
    end

    // Channel, one direction per sending side
    for (int d = 0; d < 2; d++) begin
      int r;
      beat_t b;
      beat_t out;
      r = 1 - d;

      // Transmit framing and the wire checks
      b.valid = vif[d].rst_n === 1'b1 && vif[d].tx_valid === 1'b1 && link;
      b.start = vif[d].tx_start;
      b.data = vif[d].tx_data;
      if (vif[d].rst_n === 1'b1 && vif[d].tx_valid === 1'b1) begin
        if (vif[d].tx_start === 1'b1) begin
          if (tx_n[d] != 0) model.fail(d, $sformatf("flit start after %0d beats", tx_n[d]));
          tx_n[d] = 0;
          tx_start[d] = now;
        end else if (tx_n[d] == 0) model.fail(d, "PHY beat without a flit start");
        tx_flit[d][512*tx_n[d]+:512] = vif[d].tx_data;
        tx_n[d]++;
      end else begin
        if (tx_n[d] != 0 && vif[d].rst_n === 1'b1)
          model.fail(d, $sformatf("transmitted flit cut after %0d beats", tx_n[d]));
        tx_n[d] = 0;
      end
      chan[d].push_back(b);
      if (tx_n[d] == 4) begin
        bit drop;
        int cut;
        int n;
        flit_t f;
        check_wire(d, tx_flit[d]);
        note_tx(d, tx_flit[d], tx_start[d]);
        tx_hdr[d] = flit_hdr(tx_flit[d]);
        tx_hdr_cycle[d] = now;
        tx_hdr_start[d] = tx_start[d];
        sent[d].push_back('{tx_start[d], tx_hdr[d]});
        model.post_tx(d, tx_flit[d], tx_start[d]);
        f = damage(d, tx_flit[d], drop, cut);
        n = chan[d].size();
        for (int k = 0; k < 4; k++) begin
          chan[d][n-4+k].data = f[512*k+:512];
          if (drop || (cut > 0 && k >= cut)) chan[d][n-4+k].valid = 0;
        end
        tx_n[d] = 0;
      end

      // Delay line; beats in flight are lost while the link is down
      if (!link) for (int i = 0; i < chan[d].size(); i++) chan[d][i].valid = 0;
      out = chan[d].pop_front();
      if (inject[r].size() > 0) out = inject[r].pop_front();
      vif[r].rx_valid <= out.valid && up_next;
      vif[r].rx_start <= out.valid && out.start;
      vif[r].rx_data  <= out.data;
    end

    // Receive framing as the specification gives it, on what each port samples
    for (int s = 0; s < 2; s++) begin
      bit first_edge;
      first_edge = rx_in_reset[s] && vif[s].rst_n === 1'b1;
      rx_in_reset[s] = vif[s].rst_n !== 1'b1;
      if (vif[s].rst_n !== 1'b1 || first_edge) begin
        rx_n[s] = 0;
        continue;
      end
      if (vif[s].link_up !== 1'b1 || vif[s].rx_valid !== 1'b1) begin
        if (rx_n[s] > 0) begin
          model.post_cut(s, now);
          cov.hit(CP_CUT);
        end
        rx_n[s] = 0;
        continue;
      end
      if (vif[s].rx_start === 1'b1) begin
        if (rx_n[s] > 0) begin
          model.post_cut(s, now);
          cov.hit(CP_CUT);
        end
        rx_n[s] = 0;
      end else if (rx_n[s] == 0) continue;
      rx_flit[s][512*rx_n[s]+:512] = vif[s].rx_data;
      rx_n[s]++;
      if (rx_n[s] == 4) begin
        if (flit_hdr(rx_flit[s]).ftype == PAL_FL_TYPE_DATA) rx_data_last[s] = now;
        rx_hdr[s] = flit_hdr(rx_flit[s]);
        rx_hdr_cycle[s] = now;
        model.post_rx(s, rx_flit[s], now);
        rx_n[s] = 0;
      end
    end

    if (up_next != link) begin
      vif[0].link_up <= up_next;
      vif[1].link_up <= up_next;
      link = up_next;
    end
  endfunction
endclass
