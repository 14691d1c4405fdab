// Flit link transactions and configuration

typedef enum int {
  FRAME_GOOD,
  FRAME_EARLY,
  FRAME_LATE
} frame_e;

typedef enum int {
  ERR_NONE,
  ERR_BITS,
  ERR_BURST,
  ERR_UNCORR,
  ERR_MISCORRECT,
  ERR_HDR,
  ERR_DROP,
  ERR_CUT
} err_kind_e;

typedef enum int {
  HDR_TYPE,
  HDR_NAK3,
  HDR_CNT0,
  HDR_SEQ_FAR,
  HDR_ACK_FAR
} hdr_fault_e;

typedef enum int {
  PROFILE_NONE,
  PROFILE_CORRECTABLE,
  PROFILE_UNCORR,
  PROFILE_MIXED
} profile_e;

// One upper-layer frame: a payload flit, or a frame with TLAST on the wrong beat
class fl_flit_txn;
  rand frame_e frame;
  rand int unsigned beats;
  rand int unsigned gap_before;
  rand int unsigned gap_mid;
  rand int unsigned gap_beat;
  int unsigned gap_pct;
  int unsigned gap_max;
  int unsigned bad_pct;
  payload_t payload;
  int id;

  constraint c_frame {
    frame dist {
      FRAME_GOOD  := 100 - bad_pct,
      FRAME_EARLY := bad_pct / 2,
      FRAME_LATE  := bad_pct - bad_pct / 2
    };
    if (frame == FRAME_GOOD) beats == 4;
    if (frame == FRAME_EARLY) beats inside {[1 : 3]};
    if (frame == FRAME_LATE) beats inside {[5 : 7]};
  }

  // TVALID gaps before a frame and inside it, each in gap_pct of frames
  constraint c_gap {
    if (gap_pct == 0) {
      gap_before == 0;
      gap_mid == 0;
      gap_beat == 0;
    } else {
      gap_before dist {
        0 := 100 - gap_pct,
        [1 : gap_max] :/ gap_pct
      };
      gap_mid dist {
        0 := 100 - gap_pct,
        [1 : gap_max] :/ gap_pct
      };
      gap_beat inside {[0 : beats - 1]};
    }
  }

  function new();
    gap_pct = 0;
    gap_max = 0;
    bad_pct = 0;
  endfunction

  // Bulk data is drawn with $urandom, which is far faster than randomize
  function void post_randomize();
    fill();
  endfunction

  function void fill();
    for (int i = 0; i < PAL_FL_PAYLOAD_BYTES / 4; i++) payload[32*i+:32] = $urandom;
  endfunction

  // Draw a random frame with the distributions of c_frame and c_gap. The
  // drivers draw one frame per flit, so they use $urandom here and leave
  // randomize() to frames that a test constrains.
  function void draw();
    int unsigned pick;
    pick = $urandom_range(99);
    if (pick < 100 - bad_pct) frame = FRAME_GOOD;
    else if (pick < 100 - bad_pct + bad_pct / 2) frame = FRAME_EARLY;
    else frame = FRAME_LATE;
    case (frame)
      FRAME_EARLY: beats = $urandom_range(3, 1);
      FRAME_LATE: beats = $urandom_range(7, 5);
      default: beats = 4;
    endcase
    gap_before = draw_gap();
    gap_mid = draw_gap();
    gap_beat = gap_pct == 0 ? 0 : $urandom_range(beats - 1);
    fill();
  endfunction

  function int unsigned draw_gap();
    if (gap_pct == 0 || gap_max == 0 || $urandom_range(99) >= gap_pct) return 0;
    return $urandom_range(gap_max, 1);
  endfunction

  function bit [511:0] beat_data(int b);
    bit [2047:0] f;
    f = '0;
    f[PAL_FL_PAYLOAD_BYTES*8-1:0] = payload;
    // Bytes 236 to 255 are ignored on transmit, so fill them with noise
    if (b >= 3) return {$urandom, $urandom, $urandom, $urandom, $urandom, f[1536+:352]};
    return f[512*b+:512];
  endfunction
endclass

// Damage applied by the channel to one whole flit
class fl_chan_err;
  rand err_kind_e kind;
  rand int unsigned burst_len;
  rand int unsigned offset;
  rand bit [3:0] lanes;
  rand hdr_fault_e hdr_fault;
  rand int unsigned cut_beat;
  int unsigned burst_max;

  constraint c_burst {
    burst_len inside {[1 : burst_max]};
    offset <= 2048 - burst_len;
    lanes != 0;
    cut_beat inside {[1 : 3]};
  }

  function new();
    burst_max = 25;
  endfunction

  // Draw the damage of one flit within c_burst, with $urandom because the
  // channel draws one for every flit that it damages at random
  function void draw();
    kind = err_kind_e'($urandom_range(ERR_CUT));
    burst_len = $urandom_range(burst_max, 1);
    offset = $urandom_range(2048 - burst_len);
    lanes = 4'($urandom_range(15, 1));
    hdr_fault = hdr_fault_e'($urandom_range(HDR_ACK_FAR));
    cut_beat = $urandom_range(3, 1);
  endfunction

  // Bytes of one interleave, distinct positions
  static function flit_t bad_byte(flit_t f, int lane, int pos);
    bit [7:0] v;
    v = 8'($urandom_range(255, 1));
    f[8*(4*pos+lane)+:8] ^= v;
    return f;
  endfunction

  // Apply the damage; the flit's own verdict is left to the receiver model
  function flit_t apply(flit_t f, output bit drop, output int cut);
    drop = 0;
    cut  = 0;
    case (kind)
      ERR_BITS: begin
        for (int k = 0; k < 4; k++) if (lanes[k]) f = bad_byte(f, k, $urandom_range(63));
      end
      ERR_BURST: f = add_burst(f, offset, burst_len);
      ERR_UNCORR: begin
        // Two bad bytes in one interleave, redrawn until the code gives up
        flit_t g;
        flit_t fixed;
        int corr;
        int lane;
        int p0;
        int p1;
        do begin
          lane = $urandom_range(3);
          p0 = $urandom_range(63);
          p1 = (p0 + 1 + $urandom_range(62)) % 64;
          g = bad_byte(bad_byte(f, lane, p0), lane, p1);
        end while (rs_decode(
            g, fixed, corr
        ));
        f = g;
      end
      ERR_MISCORRECT: begin
        // Two bad bytes in one interleave that the code takes for one, in
        // bytes the CRC covers, so only the CRC can catch the flit
        flit_t g;
        flit_t fixed;
        int corr;
        int lane;
        int p0;
        int p1;
        do begin
          lane = $urandom_range(3);
          p0 = $urandom_range(60);
          p1 = $urandom_range(60);
          g = bad_byte(bad_byte(f, lane, p0), lane, p1);
        end while (p0 == p1 || !rs_decode(
            g, fixed, corr
        ) || fixed[8*PAL_FL_CRC_BYTE-1:0] == f[8*PAL_FL_CRC_BYTE-1:0]);
        f = g;
      end
      ERR_HDR:   f = bad_header(f);
      ERR_DROP:  drop = 1;
      ERR_CUT:   cut = cut_beat;
      default:   ;
    endcase
    return f;
  endfunction

  // A header no correct peer sends, with code and CRC rewritten so the flit
  // passes both
  function flit_t bad_header(flit_t f);
    hdr_t h;
    h = flit_hdr(f);
    case (hdr_fault)
      HDR_TYPE: h.ftype = 3'($urandom_range(7, 4));
      HDR_NAK3: begin
        if (h.ftype > PAL_FL_TYPE_CTRL) h.ftype = PAL_FL_TYPE_CTRL;
        h.nak = 2'd3;
      end
      HDR_CNT0: begin
        if (h.ftype > PAL_FL_TYPE_CTRL) h.ftype = PAL_FL_TYPE_CTRL;
        h.nak = PAL_FL_NAK_SEL;
        h.nak_first = h.ack + 1;
        h.nak_cnt = 0;
      end
      HDR_SEQ_FAR: begin
        h.ftype = PAL_FL_TYPE_DATA;
        h.seq   = h.seq + 10'd400;
      end
      default: begin
        if (h.ftype > PAL_FL_TYPE_CTRL) h.ftype = PAL_FL_TYPE_CTRL;
        h.ack = h.ack + 10'd500;
      end
    endcase
    f[8*PAL_FL_HDR_BYTE+:PAL_FL_HDR_W] = hdr_pack(h);
    return flit_reseal(f);
  endfunction
endclass

// Test configuration: load, errors and register settings
class fl_cfg;
  rand int unsigned load_pct[2];
  rand profile_e profile[2];
  rand int unsigned err_one_in[2];
  rand int unsigned gap_pct;
  rand int unsigned bad_frame_pct;
  rand int unsigned window;
  rand int unsigned replay_timer;
  rand int unsigned nak_retry;
  rand int unsigned ack_bound;
  rand int unsigned refresh;
  rand int unsigned retrain_thresh;
  rand int unsigned retrain_limit;
  rand int unsigned retrain_timeout;
  rand int unsigned retrain_len;

  constraint c_load {
    foreach (load_pct[i]) load_pct[i] inside {[0 : 100]};
    foreach (err_one_in[i]) err_one_in[i] inside {[0 : 1000]};
    gap_pct inside {[0 : 50]};
    bad_frame_pct inside {[0 : 10]};
  }

  // The specification's legal ranges; the hole timer sits above the NAK
  // round trip of about 140 cycles and below the replay timer
  constraint c_regs {
    window inside {[1 : PAL_FL_WINDOW_MAX]};
    replay_timer inside {[400 : 8000]};
    nak_retry inside {[200 : 4000]};
    nak_retry < replay_timer;
    ack_bound inside {[0 : 200]};
    refresh inside {[16 : 4000]};
    refresh < replay_timer;
    retrain_thresh inside {[1 : 16]};
    retrain_limit inside {[1 : 8]};
    retrain_timeout inside {[3000 : 20000]};
    retrain_len inside {[10 : 2000]};
    retrain_len < retrain_timeout;
  }

  // The reset values, which a test narrows or replaces
  function void set_defaults();
    load_pct = '{100, 100};
    profile = '{PROFILE_NONE, PROFILE_NONE};
    err_one_in = '{0, 0};
    gap_pct = 0;
    bad_frame_pct = 0;
    window = PAL_FL_RST_WINDOW;
    replay_timer = PAL_FL_RST_REPLAY_TIMER;
    nak_retry = PAL_FL_RST_NAK_RETRY;
    ack_bound = PAL_FL_RST_ACK_BOUND;
    refresh = PAL_FL_RST_REFRESH;
    retrain_thresh = PAL_FL_RST_RETRAIN_THRESH;
    retrain_limit = PAL_FL_RST_RETRAIN_LIMIT;
    retrain_timeout = PAL_FL_RST_RETRAIN_TIMEOUT;
    retrain_len = 200;
  endfunction

  function new();
    set_defaults();
  endfunction

  function string describe();
    return $sformatf(
        "load %0d/%0d%%, errors 1 in %0d/%0d, window %0d, replay %0d, hole %0d, ack bound %0d, refresh %0d, thresh %0d, limit %0d",
        load_pct[0],
        load_pct[1],
        err_one_in[0],
        err_one_in[1],
        window,
        replay_timer,
        nak_retry,
        ack_bound,
        refresh,
        retrain_thresh,
        retrain_limit
    );
  endfunction
endclass
