// Cover points of the flit link test plan

typedef enum int {
  CP_SEQ_WRAP,
  CP_CORRECTED,
  CP_CORRECTED_4,
  CP_BURST_25,
  CP_BURST_26_REJECTED,
  CP_UNCORR,
  CP_CRC_ERR,
  CP_HDR_ERR,
  CP_CUT,
  CP_DROP,
  CP_DUP,
  CP_SNAK_SENT,
  CP_SNAK_RANGE,
  CP_GNAK_SENT,
  CP_HOLE_TIMER,
  CP_HOLE_TIMER_WRAP,
  CP_REPLAY_SELECTIVE,
  CP_REPLAY_CORRUPTED,
  CP_GOBACK,
  CP_TIMER_REWIND,
  CP_THREE_HOLES,
  CP_NAKQ_OVERFLOW,
  CP_ED_128,
  CP_RETRAIN,
  CP_RETRAIN_MID_REPLAY,
  CP_LINK_LOSS,
  CP_FAILED,
  CP_FAILED_TIMEOUT,
  CP_FLUSH_PEER_INIT,
  CP_FLUSH_REINIT,
  CP_INIT_REPEATED,
  CP_LOST_TX,
  CP_LOST_RX,
  CP_FRAME_EARLY,
  CP_FRAME_LATE,
  CP_FRAME_FLUSHED,
  CP_TVALID_PAUSE,
  CP_WINDOW_FULL,
  CP_WINDOW_ONE,
  CP_RESET_FIRST_CYCLE,
  CP_CTRL_IN_ARRIVAL,
  CP_REG_UNDER_TRAFFIC,
  CP_FLUSH_ACK_DROPPED,
  CP_COUNT
} cp_e;

class fl_cov;
  int hits[CP_COUNT];

  // One bin per cover point of the test plan
  covergroup cg_points with function sample (cp_e point);
    cp_point: coverpoint point {
      bins CP_SEQ_WRAP = {CP_SEQ_WRAP};
      bins CP_CORRECTED = {CP_CORRECTED};
      bins CP_CORRECTED_4 = {CP_CORRECTED_4};
      bins CP_BURST_25 = {CP_BURST_25};
      bins CP_BURST_26_REJECTED = {CP_BURST_26_REJECTED};
      bins CP_UNCORR = {CP_UNCORR};
      bins CP_CRC_ERR = {CP_CRC_ERR};
      bins CP_HDR_ERR = {CP_HDR_ERR};
      bins CP_CUT = {CP_CUT};
      bins CP_DROP = {CP_DROP};
      bins CP_DUP = {CP_DUP};
      bins CP_SNAK_SENT = {CP_SNAK_SENT};
      bins CP_SNAK_RANGE = {CP_SNAK_RANGE};
      bins CP_GNAK_SENT = {CP_GNAK_SENT};
      bins CP_HOLE_TIMER = {CP_HOLE_TIMER};
      bins CP_HOLE_TIMER_WRAP = {CP_HOLE_TIMER_WRAP};
      bins CP_REPLAY_SELECTIVE = {CP_REPLAY_SELECTIVE};
      bins CP_REPLAY_CORRUPTED = {CP_REPLAY_CORRUPTED};
      bins CP_GOBACK = {CP_GOBACK};
      bins CP_TIMER_REWIND = {CP_TIMER_REWIND};
      bins CP_THREE_HOLES = {CP_THREE_HOLES};
      bins CP_NAKQ_OVERFLOW = {CP_NAKQ_OVERFLOW};
      bins CP_ED_128 = {CP_ED_128};
      bins CP_RETRAIN = {CP_RETRAIN};
      bins CP_RETRAIN_MID_REPLAY = {CP_RETRAIN_MID_REPLAY};
      bins CP_LINK_LOSS = {CP_LINK_LOSS};
      bins CP_FAILED = {CP_FAILED};
      bins CP_FAILED_TIMEOUT = {CP_FAILED_TIMEOUT};
      bins CP_FLUSH_PEER_INIT = {CP_FLUSH_PEER_INIT};
      bins CP_FLUSH_REINIT = {CP_FLUSH_REINIT};
      bins CP_INIT_REPEATED = {CP_INIT_REPEATED};
      bins CP_LOST_TX = {CP_LOST_TX};
      bins CP_LOST_RX = {CP_LOST_RX};
      bins CP_FRAME_EARLY = {CP_FRAME_EARLY};
      bins CP_FRAME_LATE = {CP_FRAME_LATE};
      bins CP_FRAME_FLUSHED = {CP_FRAME_FLUSHED};
      bins CP_TVALID_PAUSE = {CP_TVALID_PAUSE};
      bins CP_WINDOW_FULL = {CP_WINDOW_FULL};
      bins CP_WINDOW_ONE = {CP_WINDOW_ONE};
      bins CP_RESET_FIRST_CYCLE = {CP_RESET_FIRST_CYCLE};
      bins CP_CTRL_IN_ARRIVAL = {CP_CTRL_IN_ARRIVAL};
      bins CP_REG_UNDER_TRAFFIC = {CP_REG_UNDER_TRAFFIC};
      bins CP_FLUSH_ACK_DROPPED = {CP_FLUSH_ACK_DROPPED};
    }
  endgroup

  covergroup cg_rx with function sample (int verdict, int corr, int ftype);
    cp_verdict: coverpoint verdict {
      bins pass = {V_PASS}; bins uncorr = {V_UNCORR}; bins crc = {V_CRC}; bins hdr = {V_HDR};
    }
    cp_corr: coverpoint corr {
      bins none = {0}; bins one = {1}; bins two = {2}; bins three = {3}; bins four = {4};
    }
    cp_type: coverpoint ftype {
      bins data = {0}; bins ctrl = {1}; bins init = {2}; bins init_ack = {3}; bins bad = {[4 : 7]};
    }
    x_verdict_type: cross cp_verdict, cp_type;
  endgroup

  covergroup cg_err with function sample (int kind, int burst);
    cp_kind: coverpoint kind {
      bins bits = {ERR_BITS};
      bins burst = {ERR_BURST};
      bins uncorr = {ERR_UNCORR};
      bins miscorrect = {ERR_MISCORRECT};
      bins hdr = {ERR_HDR};
      bins drop = {ERR_DROP};
      bins cut = {ERR_CUT};
    }
    cp_burst: coverpoint burst {
      bins short_burst = {[1 : 8]}; bins mid_burst = {[9 : 24]}; bins b25 = {25}; bins b26 = {26};
    }
  endgroup

  function new();
    cg_points = new();
    cg_rx = new();
    cg_err = new();
  endfunction

  function void hit(cp_e point);
    hits[point]++;
    cg_points.sample(point);
  endfunction

  function void report(string test);
    string line;
    int n;
    line = "";
    for (int i = 0; i < CP_COUNT; i++)
    if (hits[i] > 0) begin
      cp_e p;
      p = cp_e'(i);
      line = {line, " ", p.name()};
      n++;
    end
    $display("cover: %s hit %0d of %0d points:%s", test, n, CP_COUNT, line);
  endfunction
endclass
