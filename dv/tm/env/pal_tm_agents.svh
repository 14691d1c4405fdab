// Source, MAC and APB agents

typedef class tm_model;

typedef enum {
  READY_ALWAYS,
  READY_PACED,
  READY_RANDOM,
  READY_LOW
} ready_mode_e;

// Ingress source of all eight classes
class tm_source;
  virtual pal_tm_if vif;
  tm_model model;
  tm_pkt pending[8][$];
  tm_pkt cur[8];
  int beat[8];
  int xoff_left[8];
  int xoff_lag = 5;
  bit ignore_xoff;
  bit interleave = 1;
  bit hold_through_reset;
  int load_pct = 100;
  int stick;
  bit presented;
  int presented_class;
  longint beats_taken;
  longint idle_cycles;

  function new(virtual pal_tm_if vif, tm_model model);
    this.vif   = vif;
    this.model = model;
    stick = -1;
    for (int c = 0; c < 8; c++) xoff_left[c] = -1;
  endfunction

  function void push(tm_pkt p);
    pending[p.cls].push_back(p);
  endfunction

  function int backlog();
    int n;
    n = 0;
    for (int c = 0; c < 8; c++) n += pending[c].size() + (cur[c] != null);
    return n;
  endfunction

  function bit idle();
    return backlog() == 0 && !presented;
  endfunction

  function bit may_send(int c);
    if (cur[c] == null && pending[c].size() == 0) return 0;
    if (ignore_xoff) return 1;
    return xoff_left[c] != 0;
  endfunction

  // One beat of the class's current packet onto the bus
  function void present(int c);
    tm_pkt p;
    bit last;
    bit [63:0] keep;
    p = cur[c];
    last = beat[c] == p.nbeats - 1;
    keep = last ? p.last_keep : '1;
    if (p.kind == PKT_KEEP_FAULT && beat[c] == p.cut_beat) begin
      if (last) keep = p.last_keep == '1 ? 64'hFFFF_FFFF_FFFF_FFFE : ~p.last_keep;
      else keep = ~(64'd1 << ($urandom % 64));
    end
    vif.s_tvalid <= 1'b1;
    vif.s_tdata  <= p.beat_data[beat[c]];
    vif.s_tkeep  <= keep;
    vif.s_tlast  <= last;
    vif.s_tid    <= p.cls;
    vif.s_tdest  <= beat[c] == 0 ? p.port : 3'($urandom);
    vif.s_tuser  <= p.kind == PKT_ABORT && last ? 1'b1 : 1'($urandom % 2) && !last;
    presented = 1;
    presented_class = c;
  endfunction

  // One clock edge: note a taken beat, sample XOFF, present the next beat
  function void tick(longint now, bit in_reset);
    bit took;
    int choice[$];
    int c;
    took = presented && vif.s_tvalid === 1'b1 && vif.s_tready === 1'b1 && !in_reset;

    // Sample XOFF
    for (int k = 0; k < 8; k++)
      if (vif.xoff[k] !== 1'b1) xoff_left[k] = -1;
      else if (xoff_left[k] < 0) xoff_left[k] = xoff_lag;

    if (in_reset) begin
      if (!hold_through_reset) begin
        vif.s_tvalid <= 1'b0;
        presented = 0;
      end
      return;
    end

    if (took) begin
      c = presented_class;
      model.ingress_beat(cur[c], beat[c], now);
      beats_taken++;
      if (!ignore_xoff && xoff_left[c] > 0) xoff_left[c]--;
      beat[c]++;
      if (beat[c] == cur[c].nbeats) begin
        cur[c] = null;
        if (stick == c) stick = -1;
      end
      presented = 0;
    end
    if (presented) return;

    // Choose the class of the next beat
    vif.s_tvalid <= 1'b0;
    if (load_pct < 100 && $urandom % 100 >= load_pct) begin
      idle_cycles++;
      return;
    end
    if (!interleave && stick >= 0 && may_send(stick)) c = stick;
    else begin
      for (int k = 0; k < 8; k++) if (may_send(k)) choice.push_back(k);
      if (choice.size() == 0) begin
        idle_cycles++;
        return;
      end
      c = choice[$urandom%choice.size()];
    end
    if (cur[c] == null) begin
      cur[c]  = pending[c].pop_front();
      beat[c] = 0;
    end
    stick = c;
    present(c);
  endfunction

  // Reset of the block: forget what was not held
  function void reset();
    if (!hold_through_reset) begin
      for (int c = 0; c < 8; c++) cur[c] = null;
      presented = 0;
      stick = -1;
    end
  endfunction
endclass

// MAC model of one port
class tm_mac;
  virtual pal_tm_if vif;
  int port;
  ready_mode_e mode = READY_ALWAYS;
  int ready_pct = 70;
  int credit;
  int gap_left;
  bit ready;

  function new(virtual pal_tm_if vif, int port);
    this.vif  = vif;
    this.port = port;
  endfunction

  // Next TREADY, after a beat that may have ended a frame
  function void tick(bit took, bit last);
    if (took && last && mode == READY_PACED) gap_left += 20;
    case (mode)
      READY_ALWAYS: ready = 1;
      READY_LOW: ready = 0;
      READY_RANDOM: ready = $urandom % 100 < ready_pct;
      READY_PACED: begin
        // 25 Gb/s against the port's 25.6 Gb/s, with 20 bytes of preamble and gap a frame
        if (took) credit -= 256;
        credit += 250;
        if (credit > 256) credit = 256;
        if (gap_left > 0) begin
          gap_left -= 8;
          ready = 0;
        end
        else ready = credit >= 0;
      end
      default: ready = 1;
    endcase
    vif.m_tready[port] <= ready;
  endfunction
endclass

// APB master
class tm_apb;
  virtual pal_tm_if vif;
  tm_model model;
  bit busy;
  bit done;
  bit req_write;
  bit [11:0] req_addr;
  bit [31:0] req_wdata;
  bit [31:0] rsp_data;
  bit rsp_err;
  int phase;
  bit release_next;
  longint accesses;

  function new(virtual pal_tm_if vif, tm_model model);
    this.vif   = vif;
    this.model = model;
  endfunction

  function void tick(bit in_reset);
    if (in_reset && !release_next) begin
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      if (phase != 0) begin
        phase = 0;
        done = 1;
        rsp_err = 1;
      end
      return;
    end
    release_next = 0;
    case (phase)
      0:
      if (busy && !done) begin
        vif.psel <= 1'b1;
        vif.penable <= 1'b0;
        vif.pwrite <= req_write;
        vif.paddr <= req_addr;
        vif.pwdata <= req_wdata;
        phase = 1;
      end
      1: begin
        vif.penable <= 1'b1;
        phase = 2;
      end
      default:
      if (vif.pready === 1'b1) begin
        rsp_data = vif.prdata;
        rsp_err  = vif.pslverr;
        vif.psel <= 1'b0;
        vif.penable <= 1'b0;
        phase = 0;
        done = 1;
        accesses++;
      end
    endcase
  endfunction

  task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                output bit err);
    while (busy) @(negedge vif.clk);
    busy = 1;
    done = 0;
    req_write = write;
    req_addr = addr;
    req_wdata = wdata;
    while (!done) @(negedge vif.clk);
    rdata = rsp_data;
    err   = rsp_err;
    busy  = 0;
    done  = 0;
  endtask

  task write(bit [11:0] addr, bit [31:0] data);
    bit [31:0] r;
    bit err;
    transfer(1, addr, data, r, err);
    if (err) model.fail("apb", $sformatf("write of %03h answered with PSLVERR", addr));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    transfer(0, addr, 0, data, err);
    if (err) model.fail("apb", $sformatf("read of %03h answered with PSLVERR", addr));
  endtask
endclass
