// Packets and configurations

typedef enum {
  PKT_GOOD,
  PKT_ABORT,
  PKT_OVERSIZE,
  PKT_KEEP_FAULT
} pkt_kind_e;

typedef enum {
  SIZE_MIXED,
  SIZE_SMALL,
  SIZE_JUMBO,
  SIZE_ANY
} size_mix_e;

// Scoreboard view of one packet
typedef enum {
  FATE_OPEN,      // still arriving
  FATE_TAKE,      // must be sent
  FATE_EITHER,    // admission may have taken or dropped it
  FATE_DISCARD,   // must not be sent: reset discard, cut, dropped
  FATE_SENT
} pkt_fate_e;

class tm_pkt;
  rand bit [2:0] cls;
  rand bit [2:0] port;
  rand int len;
  rand pkt_kind_e kind;
  rand int cut_beat;
  size_mix_e mix = SIZE_MIXED;
  int max_len = 9216;
  int bad_pct = 0;

  int id;
  int nbeats;
  bit [511:0] beat_data[$];
  bit [63:0] last_keep;

  // Ingress and port timing
  longint first_cycle = -1;
  longint last_cycle = -1;
  longint start_cycle = -1;
  pkt_fate_e fate = FATE_OPEN;
  bit lossless;
  int cells;
  int queue;

  // Draw the size band first, so that Verilator's solver never picks a band above MAX_LEN
  rand int size_band;

  constraint c_band {size_band dist {0 := 40, 1 := 40, 2 := 20};}

  constraint c_len {
    len >= 1;
    kind != PKT_OVERSIZE -> len <= max_len;
    if (kind != PKT_OVERSIZE) {
      mix == SIZE_MIXED && size_band == 0 -> len inside {[60 : 128]};
      mix == SIZE_MIXED && size_band == 1 -> len inside {[129 : 1518]};
      mix == SIZE_MIXED && size_band == 2 -> len >= 1519;
      mix == SIZE_SMALL -> len inside {[60 : 256]};
      mix == SIZE_JUMBO -> len >= 4096;
    }
  }

  constraint c_kind_mix {
    kind dist {
      PKT_GOOD := 100 - bad_pct,
      PKT_ABORT := bad_pct / 3,
      PKT_OVERSIZE := bad_pct / 3,
      PKT_KEEP_FAULT := bad_pct - 2 * (bad_pct / 3)
    };
  }

  constraint c_kind {
    kind == PKT_OVERSIZE -> len > max_len;
    kind == PKT_OVERSIZE -> len <= max_len + 256;
    cut_beat >= 0;
    cut_beat < (len + 63) / 64;
  }

  function void post_randomize();
    fill();
  endfunction

  // Size and fill without the solver, for bulk traffic
  function void set(bit [2:0] c, bit [2:0] p, int n);
    cls  = c;
    port = p;
    len  = n;
    kind = PKT_GOOD;
    fill();
  endfunction

  function void fill();
    int tail;
    nbeats = (len + 63) / 64;
    if (kind == PKT_ABORT) nbeats = cut_beat + 1;
    beat_data.delete();
    for (int b = 0; b < nbeats; b++) begin
      bit [511:0] d;
      for (int w = 0; w < 16; w++) d[32*w+:32] = $urandom;
      beat_data.push_back(d);
    end
    tail = len - 64 * ((len + 63) / 64 - 1);
    last_keep = tail == 64 ? '1 : (64'd1 << tail) - 1;
    cells = (len + 63) / 64;
  endfunction

  // Port word k of the packet
  function bit [63:0] word(int k);
    return beat_data[k/8][64*(k%8)+:64];
  endfunction

  function int words();
    return (len + 7) / 8;
  endfunction

  function string describe();
    return $sformatf("packet %0d class %0d port %0d, %0d bytes, %s", id, cls, port, len, kind.name());
  endfunction
endclass

// Register settings that keep the register rules
class tm_cfg;
  rand bit [7:0] lossless;
  rand bit [7:0] sp;
  rand int max_len;
  rand int min_cells[8];
  rand int alpha[8];
  rand int headroom[8];
  rand int xon_delta[8];
  rand int quantum[8];
  int shared;
  int port_rate[8];
  int port_burst[8];
  int queue_rate[64];
  int queue_burst[64];
  bit enable = 1;
  bit [2:0] irq_enable = 3'b111;

  constraint c_base {
    lossless == 8'h3F;
    max_len inside {[2048 : 9216]};
    sp == 0;
  }

  constraint c_class {
    foreach (min_cells[c]) {
      lossless[c] -> min_cells[c] >= (max_len + 63) / 64;
      lossless[c] -> min_cells[c] <= 160;
      !lossless[c] -> min_cells[c] inside {[4 : 24]};
      alpha[c] inside {[3 : 9]};
      headroom[c] inside {[9 : 24]};
      xon_delta[c] inside {[4 : 32]};
      quantum[c] inside {[256 : 4096]};
    }
  }

  function new();
    set_defaults();
  endfunction

  function void post_randomize();
    shared = max_shared();
    for (int p = 0; p < 8; p++) begin
      port_rate[p]  = 0;
      port_burst[p] = 9216;
    end
    for (int q = 0; q < 64; q++) begin
      queue_rate[q]  = 0;
      queue_burst[q] = 9216;
    end
  endfunction

  // The SHARED rule of the register rules, at its limit
  function int max_shared();
    int s;
    s = 4096 - 72;
    for (int c = 0; c < 8; c++)
      if (lossless[c]) s -= min_cells[c] + headroom[c];
      else s -= 8 * min_cells[c];
    return s;
  endfunction

  // Reset values
  function void set_defaults();
    lossless = 8'h3F;
    sp = 0;
    max_len = 9216;
    for (int c = 0; c < 8; c++) begin
      min_cells[c] = c < 6 ? 144 : 16;
      alpha[c] = 6;
      headroom[c] = 16;
      xon_delta[c] = 16;
      quantum[c] = 2048;
    end
    post_randomize();
  endfunction

  function string describe();
    string s;
    s = $sformatf("LOSSLESS %02h SP %02h MAX_LEN %0d SHARED %0d", lossless, sp, max_len, shared);
    for (int c = 0; c < 8; c++)
      s = {
        s,
        $sformatf(
            " | c%0d min %0d alpha %0d hr %0d xd %0d q %0d",
            c,
            min_cells[c],
            alpha[c],
            headroom[c],
            xon_delta[c],
            quantum[c]
        )
      };
    return s;
  endfunction
endclass
