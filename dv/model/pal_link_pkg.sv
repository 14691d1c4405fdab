// Link reference model

package pal_link_pkg;

  `include "pal_params.vh"
  `include "pal_flit.vh"

  import "DPI-C" function int unsigned pal_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len
  );

  typedef bit [PAL_FLIT_BYTES*8-1:0] raw_t;
  typedef bit [PAL_CELL_BITS-1:0] cell_t;

  // Outcome of a flit at a receiver
  typedef enum int {
    RX_CRC,
    RX_TYPE,
    RX_INIT,
    RX_IGNORED,
    RX_HDR,
    RX_ACCEPT,
    RX_DUP,
    RX_AHEAD,
    RX_CTRL
  } rx_result_e;

  // Which header check rejected a flit
  typedef enum int {
    HC_NONE,
    HC_ACK,
    HC_CREDIT,
    HC_CLASS,
    HC_EOP,
    HC_ALLOC
  } hdr_check_e;

  // Link states as the model sees them from the ports
  typedef enum int {
    M_DOWN,
    M_INIT,
    M_ACTIVE,
    M_RETRAIN,
    M_FAILED
  } link_state_e;

  // Cells that may sit between the receive store and the egress port, read
  // and freed but not yet taken by the die: the XOFF bound in beats
  localparam int EGRESS_SLACK = 5;

  // Reset hold in cycles, and the cycles either side of its end in which an
  // INIT_ACK may or may not be noted, because the model sees flits at the port
  // a cycle or two before the bridge uses them
  localparam int RESET_HOLD = 4 * PAL_INIT_PERIOD;
  localparam int HOLD_EDGE = 3;

  function automatic bit [31:0] zlib_crc(input raw_t raw, input int first, input int len);
    raw_t shifted;
    shifted = raw >> (8 * first);
    return pal_zlib_crc32(shifted, len);
  endfunction

  // One flit, encoded and decoded
  class pal_flit;
    bit [PAL_SEQ_W-1:0] seq;
    bit [PAL_SEQ_W-1:0] ack;
    bit nak;
    bit [2:0] cls;
    bit [3:0] slots;
    bit [3:0] eop;
    bit [PAL_SLOT_BITS-1:0] slot[PAL_SLOTS];
    bit [15:0] cred[2];
    bit [31:0] crc0;
    bit [31:0] crc1;
    bit crc0_ok;
    bit crc1_ok;

    function bit [31:0] header();
      return {eop, slots, cls, nak, ack, seq};
    endfunction

    function void set_header(bit [31:0] word);
      seq   = word[PAL_HDR_SEQ_LSB+:PAL_SEQ_W];
      ack   = word[PAL_HDR_ACK_LSB+:PAL_SEQ_W];
      nak   = word[PAL_HDR_NAK_BIT];
      cls   = word[PAL_HDR_CLASS_LSB+:3];
      slots = word[PAL_HDR_SLOTS_LSB+:4];
      eop   = word[PAL_HDR_EOP_LSB+:PAL_EOP_W];
    endfunction

    // Encode with both CRCs computed by zlib
    function raw_t pack();
      raw_t raw;
      raw = '0;
      raw[8*PAL_HDR_BYTE+:32] = header();
      for (int s = 0; s < PAL_SLOTS; s++)
      raw[8*(PAL_SLOT0_BYTE+PAL_SLOT_BYTES*s)+:PAL_SLOT_BITS] = slot[s];
      raw[8*PAL_CRED_BYTE+:32] = {cred[1], cred[0]};
      crc0 = zlib_crc(raw, 0, PAL_CRC0_LEN);
      raw[8*PAL_CRC0_BYTE+:32] = crc0;
      crc1 = zlib_crc(raw, PAL_CRC1_START, PAL_CRC1_LEN);
      raw[8*PAL_CRC1_BYTE+:32] = crc1;
      crc0_ok = 1;
      crc1_ok = 1;
      return raw;
    endfunction

    function void unpack(raw_t raw);
      set_header(raw[8*PAL_HDR_BYTE+:32]);
      for (int s = 0; s < PAL_SLOTS; s++)
      slot[s] = raw[8*(PAL_SLOT0_BYTE+PAL_SLOT_BYTES*s)+:PAL_SLOT_BITS];
      cred[0] = raw[8*PAL_CRED_BYTE+:16];
      cred[1] = raw[8*PAL_CRED_BYTE+16+:16];
      crc0 = raw[8*PAL_CRC0_BYTE+:32];
      crc1 = raw[8*PAL_CRC1_BYTE+:32];
      crc0_ok = (crc0 == zlib_crc(raw, 0, PAL_CRC0_LEN));
      crc1_ok = (crc1 == zlib_crc(raw, PAL_CRC1_START, PAL_CRC1_LEN));
    endfunction

    function bit crc_ok();
      return crc0_ok && crc1_ok;
    endfunction

    function bit is_ctrl();
      return slots == 0;
    endfunction

    function bit is_init();
      return slots == 0 && (cls == PAL_CTRL_INIT || cls == PAL_CTRL_INIT_ACK);
    endfunction

    function bit is_normal();
      return !is_init();
    endfunction

    // Type field check
    function bit type_ok();
      if (slots != 0) return 1;
      if (cls > PAL_CTRL_INIT_ACK) return 0;
      if (eop != 0) return 0;
      if (cls != PAL_CTRL_NORMAL && nak) return 0;
      return 1;
    endfunction

    function bit cred_valid(int k);
      return cred[k][PAL_CRED_VALID_BIT];
    endfunction

    function int cred_class(int k);
      return cred[k][PAL_CRED_CLASS_LSB+:3];
    endfunction

    function bit [PAL_TOTAL_W-1:0] cred_total(int k);
      return cred[k][PAL_CRED_TOTAL_LSB+:PAL_TOTAL_W];
    endfunction

    function pal_flit copy();
      pal_flit f = new();
      f.seq = seq;
      f.ack = ack;
      f.nak = nak;
      f.cls = cls;
      f.slots = slots;
      f.eop = eop;
      f.slot = slot;
      f.cred = cred;
      f.crc0 = crc0;
      f.crc1 = crc1;
      f.crc0_ok = crc0_ok;
      f.crc1_ok = crc1_ok;
      return f;
    endfunction

    function string describe();
      if (slots == 0)
        return $sformatf(
            "ctrl%0d seq=%0d ack=%0d nak=%0d cred=%04h/%04h", cls, seq, ack, nak, cred[0], cred[1]
        );
      return $sformatf(
          "data c%0d seq=%0d ack=%0d nak=%0d slots=%0d eop=%b cred=%04h/%04h",
          cls,
          seq,
          ack,
          nak,
          slots,
          eop,
          cred[0],
          cred[1]
      );
    endfunction
  endclass

  // Build a flit from its fields, CRCs included
  function automatic raw_t encode_fields(bit [31:0] header_word, bit [31:0] cred_word,
                                         raw_t payload_from);
    pal_flit f = new();
    f.unpack(payload_from);
    f.set_header(header_word);
    f.cred[0] = cred_word[15:0];
    f.cred[1] = cred_word[31:16];
    return f.pack();
  endfunction

  function automatic bit [PAL_SEQ_W-1:0] seq_add(bit [PAL_SEQ_W-1:0] a, int b);
    return a + b[PAL_SEQ_W-1:0];
  endfunction

  // One side of the link: its transmit tracker and its receiver
  class pal_side_model;
    string name;
    int errors;

    // Link state and tags
    link_state_e state;
    bit [PAL_TAG_W-1:0] own_tag;
    bit [PAL_TAG_W-1:0] peer_tag;
    bit peer_known;
    bit [PAL_TAG_W-1:0] prev_peer_tag;
    int flushes_seen;
    bit tx_resync;
    bit tag_unsure;
    bit answer_due;
    int flushes;

    // Reset hold: cycles since the reset, echoes noted and their cycles
    int hold_ticks;
    bit first_init_due;
    int echo_tick[$];
    bit [PAL_TAG_W-1:0] echo_tag[$];
    bit [PAL_TAG_W-1:0] first_tag;
    int active_ack_inits;

    // Registers mirrored by the testbench
    int credit_limit[PAL_CLASSES];
    int rx_alloc[PAL_CLASSES];
    int rx_slack[PAL_CLASSES];
    int window;
    int retrain_limit;
    int retrain_timeout;

    // Retrain and FAILED tracking
    int retrains_pending;
    int retrain_cycles;
    bit link_seen_down;
    int failed_by_count;
    int failed_by_timeout;

    // Transmit tracker
    bit [PAL_SEQ_W-1:0] tx_next;
    bit [PAL_SEQ_W-1:0] tx_oldest;
    bit [PAL_SEQ_W-1:0] tx_last_data;
    bit tx_any_data;
    bit [PAL_TOTAL_W-1:0] sent[PAL_CLASSES];
    bit [PAL_TOTAL_W-1:0] rcvd[PAL_CLASSES];
    int tx_pos[PAL_CLASSES];
    int tx_part_cls;
    pal_flit desc[int];
    int desc_start[int];
    int desc_end[int];
    int stream_sent[PAL_CLASSES];
    int stream_acked[PAL_CLASSES];
    bit [PAL_SLOT_BITS-1:0] last_head[PAL_CLASSES];
    bit last_head_valid[PAL_CLASSES];
    int head_cls[$];
    bit [PAL_SLOT_BITS-1:0] head_slot[$];
    int flush_lost;
    bit [PAL_SLOT_BITS-1:0] flush_head[PAL_CLASSES];
    bit flush_head_valid[PAL_CLASSES];
    int entry0_next;
    int max_unacked;
    int rewinds;
    int rewinds_at_wrap;
    int replays;
    bit in_replay;
    int acks_in_replay;
    int acks_past_replay;
    int naks_rcvd;
    int nak_flits_sent;

    // Receiver
    bit [PAL_SEQ_W-1:0] rx_expected;
    bit [PAL_SEQ_W-1:0] rx_last;
    bit nak_pending;
    bit part_valid;
    int part_cls;
    int part_n;
    bit [PAL_SLOT_BITS-1:0] part_slot[PAL_SLOTS_PER_CELL];
    cell_t acc_cell[PAL_CLASSES][$];
    bit acc_eop[PAL_CLASSES][$];
    bit [PAL_TOTAL_W-1:0] delivered[PAL_CLASSES];
    int tx_start_offset;
    int tx_completing;
    int nak_wanted;
    int nak_wait;

    // Event counts that mirror the bridge counters
    int crc_err;
    int hdr_err;
    int seq_err;
    int dup;

    function new(string name);
      this.name = name;
      errors = 0;
      window = PAL_WINDOW_MAX;
      retrain_limit = 4;
      retrain_timeout = 8192;
      for (int c = 0; c < PAL_CLASSES; c++) begin
        credit_limit[c] = 128;
        rx_alloc[c] = 128;
        rx_slack[c] = EGRESS_SLACK;
      end
      reset();
    endfunction

    function void fail(string msg);
      errors++;
      $error("%s model: %s", name, msg);
    endfunction

    // Bridge reset
    function void reset();
      state = M_DOWN;
      own_tag = 0;
      answer_due = 0;
      peer_known = 0;
      hold_ticks = 0;
      first_init_due = 1;
      crc_err = 0;
      hdr_err = 0;
      seq_err = 0;
      dup = 0;
      echo_tick.delete();
      echo_tag.delete();
      tx_resync = 0;
      entry0_next = 0;
      retrains_pending = 0;
      restart_link_state();
    endfunction

    // State that restarts on every flush and reset
    function void restart_link_state();
      tx_next = 0;
      tx_oldest = 0;
      tx_any_data = 0;
      tx_part_cls = -1;
      in_replay = 0;
      desc.delete();
      desc_start.delete();
      desc_end.delete();
      for (int c = 0; c < PAL_CLASSES; c++) begin
        stream_sent[c] = 0;
        stream_acked[c] = 0;
        last_head_valid[c] = 0;
        sent[c] = 0;
        rcvd[c] = 0;
        tx_pos[c] = 0;
        delivered[c] = 0;
        acc_cell[c].delete();
        acc_eop[c].delete();
      end
      rx_expected = 0;
      rx_last = '1;
      nak_pending = 0;
      nak_wanted = 0;
      part_valid = 0;
      part_n = 0;
    endfunction

    // Entry to INIT from DOWN or by a flush
    function void enter_init(bit flush);
      retrains_pending = 0;
      state = M_INIT;
      own_tag = own_tag + 1;
      peer_known = 0;
      if (flush) begin
        flush_lost = lost_now();
        for (int c = 0; c < PAL_CLASSES; c++) begin
          flush_head[c] = last_head[c];
          flush_head_valid[c] = last_head_valid[c];
        end
        flushes++;
        tx_resync   = 1;
        entry0_next = -1;
        restart_link_state();
      end
    endfunction

    // Entry to RETRAIN, by a request or a fall of link-up
    function void enter_retrain(bit link_up);
      state = M_RETRAIN;
      entry0_next = -1;
      retrain_cycles = 0;
      link_seen_down = !link_up;
      if (unacked() > 0) retrains_pending++;
      if (retrains_pending > retrain_limit) begin
        state = M_FAILED;
        failed_by_count++;
      end
    endfunction

    // Cells of this side's transmit store that a flush now frees as lost,
    // not counting the rest of a packet whose start was sent
    function int lost_now();
      int n = 0;
      for (int c = 0; c < PAL_CLASSES; c++)
      n += (stream_sent[c] + PAL_SLOTS_PER_CELL - 1) / PAL_SLOTS_PER_CELL - stream_acked[c] / PAL_SLOTS_PER_CELL;
      return n;
    endfunction

    // Per-cycle link events seen at the PHY port
    function void tick(bit in_reset, bit link_up, bit retrain_req);
      if (in_reset) return;
      if (hold_ticks <= RESET_HOLD + HOLD_EDGE) hold_ticks++;
      case (state)
        M_DOWN:
        if (link_up && hold_ticks > RESET_HOLD) begin
          if (first_init_due) own_tag = echo_until(hold_ticks);
          enter_init(0);
        end
        M_INIT:   if (!link_up) state = M_DOWN;
        M_ACTIVE: if (!link_up || retrain_req) enter_retrain(link_up);
        M_RETRAIN: begin
          retrain_cycles++;
          if (!link_up) link_seen_down = 1;
          if (retrain_cycles > retrain_timeout) begin
            state = M_FAILED;
            failed_by_timeout++;
          end else if (link_up && link_seen_down) begin
            state = M_ACTIVE;
            nak_pending = 0;
          end
        end
        default:  ;
      endcase
      if (nak_wanted > 0) begin
        nak_wait++;
        if (nak_wait > 600 && state == M_ACTIVE) begin
          fail($sformatf("a NAK was due for %0d cycles and none left", nak_wait));
          nak_wanted = 0;
        end
      end
    endfunction

    // A flit cut short at the receive port
    function void on_cut();
      crc_err++;
      if (state == M_ACTIVE) request_nak();
    endfunction

    function void request_nak();
      if (!nak_pending) begin
        nak_pending = 1;
        if (nak_wanted == 0) nak_wait = 0;
        nak_wanted++;
      end
    endfunction

    // Far-end credit in use for a class
    function int credit_used(int c);
      bit [PAL_TOTAL_W-1:0] used;
      used = sent[c] - rcvd[c];
      return used;
    endfunction

    function int unacked();
      bit [PAL_SEQ_W-1:0] n;
      n = tx_next - tx_oldest;
      return n;
    endfunction

    // Last echo noted up to a cycle of the hold, 0 when none
    function bit [PAL_TAG_W-1:0] echo_until(int tick);
      bit [PAL_TAG_W-1:0] tag;
      tag = 0;
      foreach (echo_tag[i]) if (echo_tick[i] <= tick) tag = echo_tag[i];
      return tag;
    endfunction

    // The first INIT after reset carries the last echo of the hold plus one
    function void check_first_tag(bit [PAL_TAG_W-1:0] tag);
      bit [PAL_TAG_W-1:0] early;
      bit [PAL_TAG_W-1:0] late;
      early = echo_until(RESET_HOLD - HOLD_EDGE) + 1;
      late  = echo_until(RESET_HOLD + HOLD_EDGE) + 1;
      if (tag != early && tag != late)
        fail($sformatf(
             "first tag after reset %0d, expected %0d (last echo of the hold plus one)", tag, late
             ));
      first_init_due = 0;
      first_tag = tag;
      tag_unsure = 0;
      own_tag = tag;
    endfunction

    // Check a flit that this side put on the wire
    function void on_tx(pal_flit f);
      if (state == M_FAILED) fail($sformatf("flit sent in FAILED: %s", f.describe()));
      if (!f.crc0_ok) fail($sformatf("CRC0 differs from zlib on %s", f.describe()));
      if (!f.crc1_ok) fail($sformatf("CRC1 differs from zlib on %s", f.describe()));
      if (!f.type_ok()) begin
        fail($sformatf("impossible type field sent: %s", f.describe()));
        return;
      end

      // INIT and INIT_ACK fields
      if (hold_ticks < RESET_HOLD - HOLD_EDGE)
        fail($sformatf("%s sent %0d cycles into the reset hold", f.describe(), hold_ticks));
      if (f.is_init()) begin
        if (first_init_due) check_first_tag(f.seq);
        else if (f.seq != own_tag && state == M_INIT && !tag_unsure)
          fail($sformatf("INIT tag %0d, expected %0d", f.seq, own_tag));
        tag_unsure = 0;
        own_tag = f.seq;
        if (f.cls == PAL_CTRL_INIT_ACK && f.cred[0][PAL_INIT_ACTIVE_BIT]) begin
          answer_due = 0;
          active_ack_inits++;
        end
        if (f.cls == PAL_CTRL_INIT) begin
          if (f.ack != 0 || f.cred[0] != 0 || f.cred[1] != 0)
            fail($sformatf("INIT with non-zero fields: %s", f.describe()));
        end else begin
          if (peer_known && f.ack != peer_tag && f.ack != prev_peer_tag)
            fail($sformatf("INIT_ACK echoes %0d, peer tag is %0d", f.ack, peer_tag));
          if (f.cred[0][15:1] != 0 || f.cred[1] != 0)
            fail($sformatf("INIT_ACK with credit bits other than the active bit: %s", f.describe()
                 ));
        end
        if (tx_resync) begin
          tx_resync   = 0;
          entry0_next = 0;
          restart_link_state();
        end
        return;
      end

      // Normal flits after a flush wait for the handshake
      if (tx_resync) return;
      if (answer_due) begin
        fail($sformatf("%s sent before the INIT_ACK that answers the peer's INIT_ACK", f.describe()
             ));
        answer_due = 0;
      end

      // Credit entries
      for (int k = 0; k < 2; k++)
      if (!f.cred_valid(k)) fail($sformatf("credit entry %0d not valid: %s", k, f.describe()));
      if (entry0_next >= 0 && f.cred_class(0) != entry0_next)
        fail($sformatf(
             "credit entry 0 carries class %0d, round robin expects %0d",
             f.cred_class(
                 0
             ),
             entry0_next
             ));
      entry0_next = (f.cred_class(0) + 1) % PAL_CLASSES;
      for (int k = 0; k < 2; k++) begin
        bit [PAL_TOTAL_W-1:0] ahead;
        ahead = f.cred_total(k) - delivered[f.cred_class(k)];
        if (ahead > 8 && ahead < 2048)
          fail($sformatf(
               "class %0d released total %0d runs %0d ahead of the cells delivered",
               f.cred_class(
                   k
               ),
               f.cred_total(
                   k
               ),
               ahead
               ));
      end
      if (f.nak) nak_flits_sent++;
      if (f.nak && nak_wanted > 0) nak_wanted--;
      if (f.is_ctrl()) return;

      // Data flits: new ones extend the class's slot stream
      if (f.seq == tx_next) begin
        int c;
        int new_cells;
        c = f.cls;
        if (tx_part_cls >= 0 && tx_part_cls != c)
          fail($sformatf(
               "new flit of class %0d while class %0d holds a partly sent cell", c, tx_part_cls));
        new_cells = 0;
        tx_start_offset = tx_pos[c];
        tx_completing = (tx_pos[c] + f.slots) / PAL_SLOTS_PER_CELL;
        for (int q = tx_pos[c]; q < tx_pos[c] + f.slots; q++)
        if (q % PAL_SLOTS_PER_CELL == 0) begin
          new_cells++;
          last_head[c] = f.slot[q-tx_pos[c]];
          last_head_valid[c] = 1;
          head_cls.push_back(c);
          head_slot.push_back(f.slot[q-tx_pos[c]]);
        end
        stream_sent[c] += f.slots;
        desc_end[f.seq] = stream_sent[c];
        tx_pos[c] = (tx_pos[c] + f.slots) % PAL_SLOTS_PER_CELL;
        tx_part_cls = (tx_pos[c] != 0) ? c : -1;
        sent[c] = sent[c] + new_cells;
        if (credit_used(c) > credit_limit[c])
          fail($sformatf(
               "far-end credit of class %0d overdrawn: %0d cells out, limit %0d",
               c,
               credit_used(
                   c
               ),
               credit_limit[c]
               ));
        desc[f.seq] = f.copy();
        desc_start[f.seq] = tx_start_offset;
        tx_next = tx_next + 1;
        if (unacked() > max_unacked) max_unacked = unacked();
        if (unacked() > window + PAL_HEADROOM)
          fail($sformatf(
               "%0d flits unacked, window limit %0d plus %0d in flight",
               unacked(),
               window,
               PAL_HEADROOM
               ));
        in_replay = 0;
      end else begin
        pal_flit o;
        if (!desc.exists(f.seq)) begin
          fail($sformatf("data flit seq %0d is neither new (%0d) nor a replay", f.seq, tx_next));
          return;
        end
        o = desc[f.seq];
        tx_start_offset = desc_start[f.seq];
        tx_completing = (tx_start_offset + f.slots) / PAL_SLOTS_PER_CELL;
        if (o.cls != f.cls || o.slots != f.slots || o.eop != f.eop || o.slot != f.slot)
          fail($sformatf("replayed flit %0d differs from the original %s", f.seq, o.describe()));
        if (!tx_any_data || f.seq != seq_add(tx_last_data, 1)) begin
          rewinds++;
          if (f.seq > tx_next) rewinds_at_wrap++;
        end
        replays++;
        in_replay = 1;
      end
      tx_last_data = f.seq;
      tx_any_data  = 1;
    endfunction

    // Sender side of an ack or NAK that passed the checks
    function void apply_ack(bit [PAL_SEQ_W-1:0] ack, bit nak);
      bit [PAL_SEQ_W-1:0] step;
      step = ack + 1 - tx_oldest;
      if (step <= unacked()) begin
        if (step != 0) retrains_pending = 0;
        if (step != 0 && in_replay) begin
          bit [PAL_SEQ_W-1:0] pointer_step;
          pointer_step = tx_last_data + 1 - tx_oldest;
          acks_in_replay++;
          if (step > pointer_step) acks_past_replay++;
        end
        while (tx_oldest != seq_add(
            ack, 1
        )) begin
          if (desc_end.exists(tx_oldest) && desc.exists(tx_oldest))
            stream_acked[desc[tx_oldest].cls] = desc_end[tx_oldest];
          tx_oldest = tx_oldest + 1;
        end
      end
      if (nak) naks_rcvd++;
    endfunction

    function bit ack_in_range(bit [PAL_SEQ_W-1:0] ack);
      bit [PAL_SEQ_W-1:0] d;
      d = ack - (tx_oldest - 1);
      return d <= unacked();
    endfunction

    function bit credit_in_range(pal_flit f);
      for (int k = 0; k < 2; k++)
      if (f.cred_valid(k)) begin
        bit [PAL_TOTAL_W-1:0] t_ahead;
        bit [PAL_TOTAL_W-1:0] s_ahead;
        t_ahead = f.cred_total(k) - rcvd[f.cred_class(k)];
        s_ahead = sent[f.cred_class(k)] - rcvd[f.cred_class(k)];
        if (t_ahead > s_ahead) return 0;
      end
      return 1;
    endfunction

    // Receive a whole flit at this side's PHY port
    function rx_result_e on_rx(pal_flit f, output hdr_check_e why);
      bit [PAL_SEQ_W-1:0] d;
      int completing;
      cell_t word;
      why = HC_NONE;

      if (!f.crc_ok()) begin
        crc_err++;
        if (state == M_ACTIVE) request_nak();
        return RX_CRC;
      end
      if (!f.type_ok()) begin
        hdr_err++;
        if (state == M_ACTIVE) request_nak();
        return RX_TYPE;
      end

      // INIT handshake
      if (f.is_init()) begin
        if (first_init_due && f.cls == PAL_CTRL_INIT_ACK && hold_ticks <= RESET_HOLD + HOLD_EDGE) begin
          echo_tick.push_back(hold_ticks);
          echo_tag.push_back(f.ack);
        end
        if (state != M_INIT && state != M_ACTIVE) return RX_INIT;
        // An INIT_ACK from a new peer session in ACTIVE counts as its INIT
        if (f.cls == PAL_CTRL_INIT || (state == M_ACTIVE && f.seq != peer_tag)) begin
          if (state == M_ACTIVE) enter_init(1);
          if (f.seq != peer_tag) prev_peer_tag = peer_tag;
          peer_tag   = f.seq;
          peer_known = 1;
        end else begin
          if (state == M_INIT) begin
            if (f.seq != peer_tag) prev_peer_tag = peer_tag;
            peer_tag   = f.seq;
            peer_known = 1;
            if (f.ack == own_tag) begin
              state = M_ACTIVE;
              answer_due = !f.cred[0][PAL_INIT_ACTIVE_BIT];
            end
          end
        end
        return RX_INIT;
      end
      if (state != M_ACTIVE) return RX_IGNORED;

      // Header range checks
      d = f.seq - rx_expected;
      if (!ack_in_range(f.ack)) why = HC_ACK;
      else if (!credit_in_range(f)) why = HC_CREDIT;
      if (why != HC_NONE) begin
        hdr_err++;
        request_nak();
        return RX_HDR;
      end

      // Fields of every flit that passed
      apply_ack(f.ack, f.nak);
      for (int k = 0; k < 2; k++) if (f.cred_valid(k)) rcvd[f.cred_class(k)] = f.cred_total(k);

      if (f.is_ctrl()) begin
        if (d != 0 && d < PAL_SEQ_W'(1024 - PAL_RING)) begin
          seq_err++;
          request_nak();
        end
        return RX_CTRL;
      end
      if (d >= PAL_SEQ_W'(1024 - PAL_RING)) begin
        dup++;
        return RX_DUP;
      end
      if (d != 0) begin
        seq_err++;
        request_nak();
        return RX_AHEAD;
      end

      // Checks of the expected data flit
      completing = ((part_valid ? part_n : 0) + f.slots) / PAL_SLOTS_PER_CELL;
      if (part_valid && part_cls != f.cls) why = HC_CLASS;
      else if ((f.eop >> completing) != 0) why = HC_EOP;
      else if (acc_cell[f.cls].size() - rx_slack[f.cls] + completing > rx_alloc[f.cls])
        why = HC_ALLOC;
      if (why != HC_NONE) begin
        hdr_err++;
        request_nak();
        return RX_HDR;
      end

      // Accept and reassemble cells
      rx_last = f.seq;
      rx_expected = f.seq + 1;
      nak_pending = 0;
      begin
        int done;
        done = 0;
        for (int s = 0; s < f.slots; s++) begin
          if (!part_valid) begin
            part_valid = 1;
            part_cls = f.cls;
            part_n = 0;
          end
          part_slot[part_n] = f.slot[s];
          part_n++;
          if (part_n == PAL_SLOTS_PER_CELL) begin
            for (int k = 0; k < PAL_SLOTS_PER_CELL; k++)
            word[PAL_SLOT_BITS*k+:PAL_SLOT_BITS] = part_slot[k];
            acc_cell[f.cls].push_back(word);
            acc_eop[f.cls].push_back(f.eop[done]);
            done++;
            part_valid = 0;
            part_n = 0;
          end
        end
      end
      return RX_ACCEPT;
    endfunction
  endclass

endpackage
