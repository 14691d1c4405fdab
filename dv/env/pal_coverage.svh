// Functional coverage

class pal_coverage;
  int hits[CP_COUNT];

  // Sampled values
  cover_e point;
  int packet_class;
  int packet_cells;
  err_kind_e error_kind;
  link_state_e error_state;
  int packet_seen[PAL_CLASSES][4];
  int error_seen[8][5];

  // One bin per cover point of the test plan
  covergroup cg_events;
    coverpoint point {
      bins CP_SEQ_WRAP = {CP_SEQ_WRAP};
      bins CP_CRC_ERR = {CP_CRC_ERR};
      bins CP_HDR_TYPE = {CP_HDR_TYPE};
      bins CP_HDR_ACK = {CP_HDR_ACK};
      bins CP_HDR_CREDIT = {CP_HDR_CREDIT};
      bins CP_HDR_CLASS = {CP_HDR_CLASS};
      bins CP_HDR_EOP = {CP_HDR_EOP};
      bins CP_DUP = {CP_DUP};
      bins CP_SEQ_AHEAD = {CP_SEQ_AHEAD};
      bins CP_REWIND = {CP_REWIND};
      bins CP_REWIND_AT_WRAP = {CP_REWIND_AT_WRAP};
      bins CP_TIMER_REPLAY = {CP_TIMER_REPLAY};
      bins CP_NAK_LOST = {CP_NAK_LOST};
      bins CP_RETRAIN = {CP_RETRAIN};
      bins CP_RETRAIN_IN_REPLAY = {CP_RETRAIN_IN_REPLAY};
      bins CP_LINK_LOSS = {CP_LINK_LOSS};
      bins CP_CREDIT_ONLY_LOST = {CP_CREDIT_ONLY_LOST};
      bins CP_CREDIT_STARVED = {CP_CREDIT_STARVED};
      bins CP_BE_FLOOD_AT_MIN = {CP_BE_FLOOD_AT_MIN};
      bins CP_BE_DROP = {CP_BE_DROP};
      bins CP_MIN_RAISED = {CP_MIN_RAISED};
      bins CP_WINDOW_FULL = {CP_WINDOW_FULL};
      bins CP_WINDOW_CLAMP = {CP_WINDOW_CLAMP};
      bins CP_XOFF_MID_CELL = {CP_XOFF_MID_CELL};
      bins CP_XOFF_BACKPRESSURE = {CP_XOFF_BACKPRESSURE};
      bins CP_ABORT_BEAT = {CP_ABORT_BEAT};
      bins CP_PEER_FLUSH = {CP_PEER_FLUSH};
      bins CP_INIT_OVERLAP = {CP_INIT_OVERLAP};
      bins CP_RESET_FIRST_CYCLE = {CP_RESET_FIRST_CYCLE};
      bins CP_ONE_WAY_RETRAINS = {CP_ONE_WAY_RETRAINS};
      bins CP_DUP_OTHER_CLASS = {CP_DUP_OTHER_CLASS};
      bins CP_OVERSIZE = {CP_OVERSIZE};
      bins CP_CREDIT_ERR = {CP_CREDIT_ERR};
      bins CP_CREDIT_ERR_HELD = {CP_CREDIT_ERR_HELD};
      bins CP_LOST_CELLS = {CP_LOST_CELLS};
      bins CP_LOST_OPEN_PACKET = {CP_LOST_OPEN_PACKET};
      bins CP_FAILED_COUNT = {CP_FAILED_COUNT};
      bins CP_FAILED_TIMEOUT = {CP_FAILED_TIMEOUT};
      bins CP_FAILED_IRQ = {CP_FAILED_IRQ};
      bins CP_FAILED_REINIT = {CP_FAILED_REINIT};
      bins CP_HDR_ALLOC = {CP_HDR_ALLOC};
      bins CP_REG_FIRST_WRITE = {CP_REG_FIRST_WRITE};
      bins CP_COUNTER_CLEAR_BUSY = {CP_COUNTER_CLEAR_BUSY};
      bins CP_RANDOM_INIT = {CP_RANDOM_INIT};
      bins CP_BRINGUP_LINK_DROP = {CP_BRINGUP_LINK_DROP};
      bins CP_RESET_PEER_INIT = {CP_RESET_PEER_INIT};
      bins CP_HOLD_ECHO = {CP_HOLD_ECHO};
      bins CP_REINIT_AFTER_RESET = {CP_REINIT_AFTER_RESET};
      bins CP_DUP_ACK = {CP_DUP_ACK};
      bins CP_ACK_IN_REPLAY = {CP_ACK_IN_REPLAY};
      bins CP_ACK_PASSES_REPLAY = {CP_ACK_PASSES_REPLAY};
      bins CP_XOFF_BOUND_REACHED = {CP_XOFF_BOUND_REACHED};
      bins CP_CLASS_STREAK = {CP_CLASS_STREAK};
    }
  endgroup

  // Ingress packets by class and length
  covergroup cg_packets;
    cp_class: coverpoint packet_class {
      bins lossless[] = {[0 : PAL_LOSSLESS - 1]};
      bins best_effort[] = {[PAL_LOSSLESS : PAL_CLASSES - 1]};
    }
    cp_cells: coverpoint packet_cells {
      bins one = {1};
      bins short_packet = {[2 : 4]};
      bins medium_packet = {[5 : 9]};
      bins long_packet = {[10 : $]};
    }
    class_x_cells: cross cp_class, cp_cells;
  endgroup

  // Channel damage by kind and by the link state of the receiving side
  covergroup cg_errors;
    cp_kind: coverpoint error_kind {
      bins flip = {ERR_FLIP};
      bins burst = {ERR_BURST};
      bins drop = {ERR_DROP};
      bins header_type = {ERR_TYPE};
      bins header_ack = {ERR_ACK};
      bins header_credit = {ERR_CREDIT};
      bins header_class = {ERR_CLASS};
      bins header_eop = {ERR_EOP};
    }
    cp_state: coverpoint error_state {
      bins down = {M_DOWN};
      bins init = {M_INIT};
      bins active = {M_ACTIVE};
      bins retrain = {M_RETRAIN};
      bins failed = {M_FAILED};
    }
    kind_x_state: cross cp_kind, cp_state;
  endgroup

  function new();
    cg_events  = new();
    cg_packets = new();
    cg_errors  = new();
  endfunction

  function void hit(cover_e which);
    hits[which]++;
    point = which;
    cg_events.sample();
  endfunction

  function void packet(int cls, int cells);
    packet_class = cls;
    packet_cells = cells;
    cg_packets.sample();
    packet_seen[cls][(cells<=1)?0 : (cells<=4)?1 : (cells<=9)?2 : 3]++;
  endfunction

  function void error(err_kind_e kind, link_state_e state);
    error_kind  = kind;
    error_state = state;
    cg_errors.sample();
    error_seen[kind][state]++;
  endfunction

  function bit reached(cover_e which);
    return hits[which] > 0;
  endfunction

  function string reached_list();
    string text;
    text = "";
    for (int k = 0; k < CP_COUNT; k++) begin
      cover_e which;
      which = cover_e'(k);
      if (hits[k] > 0) text = {text, " ", which.name()};
    end
    return text;
  endfunction

  // Cross bins reached, counted here because Verilator's get_coverage() returns 0
  function string cross_summary();
    int packets;
    int errors;
    packets = 0;
    errors  = 0;
    foreach (packet_seen[c, b]) if (packet_seen[c][b] > 0) packets++;
    foreach (error_seen[k, m]) if (error_seen[k][m] > 0) errors++;
    return $sformatf(
        "%0d of %0d class and length bins, %0d of %0d error kind and link state bins",
        packets,
        PAL_CLASSES * 4,
        errors,
        8 * 5
    );
  endfunction
endclass
