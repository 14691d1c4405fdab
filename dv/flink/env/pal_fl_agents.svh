// Upper-layer and APB agents

typedef class fl_model;

// Transmit AXI4-Stream driver of one side
class fl_ul_driver;
  virtual pal_fl_if vif;
  int side;
  fl_cfg cfg;
  fl_flit_txn cur;
  fl_flit_txn script[$];
  bit enabled;
  bit resume_after_reset;
  bit release_next;
  int beat;
  int wait_left;
  int credit;
  int frames;

  function new(virtual pal_fl_if vif, int side, fl_cfg cfg);
    this.vif  = vif;
    this.side = side;
    this.cfg  = cfg;
    enabled   = 0;
  endfunction

  // Draw the next frame under the configuration's knobs
  function fl_flit_txn draw();
    fl_flit_txn t;
    t = new();
    t.gap_pct = cfg.gap_pct;
    t.gap_max = cfg.gap_pct == 0 ? 0 : 20;
    t.bad_pct = cfg.bad_frame_pct;
    t.draw();
    t.id = frames++;
    return t;
  endfunction

  // Queue a frame chosen by a test, sent ahead of the random ones
  function void push(fl_flit_txn t);
    t.id = frames++;
    script.push_back(t);
  endfunction

  function bit idle();
    return cur == null && script.size() == 0;
  endfunction

  function void present();
    bit [511:0] d;
    if (beat < 4) d = cur.beat_data(beat);
    else d = {16{$urandom}};
    vif.s_tvalid <= 1'b1;
    vif.s_tdata  <= d;
    vif.s_tlast  <= (beat == cur.beats - 1);
  endfunction

  // One clock edge: note a taken beat, then present the next
  function void tick();
    bit took;
    took = vif.s_tvalid === 1'b1 && vif.s_tready === 1'b1 && vif.rst_n === 1'b1;
    if (vif.rst_n !== 1'b1 && !release_next) begin
      if (!resume_after_reset) cur = null;
      vif.s_tvalid <= 1'b0;
      return;
    end
    release_next = 0;
    if (took) begin
      beat++;
      if (beat == cur.beats) cur = null;
      else if (beat == cur.gap_beat) wait_left = cur.gap_mid;
    end
    if (cur != null && vif.s_tvalid === 1'b1 && !took) return;

    // Offered load as a beat budget
    if (credit < 800) credit += enabled ? cfg.load_pct[side] : 0;
    if (cur == null) begin
      if (script.size() > 0) cur = script.pop_front();
      else if (enabled && credit >= 400) cur = draw();
      if (cur != null) begin
        beat = 0;
        wait_left = cur.gap_before;
        if (cur.gap_beat == 0) wait_left += cur.gap_mid;
        credit -= (credit >= 400) ? 400 : credit;
      end
    end
    if (cur == null || wait_left > 0) begin
      if (wait_left > 0) wait_left--;
      vif.s_tvalid <= 1'b0;
      return;
    end
    present();
  endfunction
endclass

// Transmit monitor: the specification's framing of the taken beats
class fl_tx_monitor;
  virtual pal_fl_if vif;
  int side;
  fl_model model;
  int beats;
  bit discarding;
  bit [2047:0] frame;
  longint first_cycle;
  longint first_cycles[$];

  function new(virtual pal_fl_if vif, int side, fl_model model);
    this.vif   = vif;
    this.side  = side;
    this.model = model;
  endfunction

  function void tick(longint now);
    if (vif.rst_n !== 1'b1) begin
      beats = 0;
      discarding = 0;
      return;
    end
    if (!(vif.s_tvalid === 1'b1 && vif.s_tready === 1'b1)) return;
    if (beats == 0) begin
      first_cycle = now;
      first_cycles.push_back(now);
      model.post_first(side, now);
    end
    if (beats < 4) frame[512*beats+:512] = vif.s_tdata;
    beats++;
    if (discarding) begin
      if (vif.s_tlast) begin
        beats = 0;
        discarding = 0;
      end
      return;
    end
    if (vif.s_tlast) begin
      if (beats == 4) model.post_whole(side, frame[PAL_FL_PAYLOAD_BYTES*8-1:0], now);
      else model.post_bad(side, now);
      beats = 0;
    end else if (beats == 4) begin
      model.post_bad(side, now);
      discarding = 1;
    end
  endfunction
endclass

// Receive monitor: whole flits delivered on m_axis, which has no TREADY
class fl_rx_monitor;
  virtual pal_fl_if vif;
  int side;
  fl_model model;
  int beats;
  bit [2047:0] flit;
  longint first_cycle;
  longint deliveries;
  longint first_beats[$];
  bit was_reset;

  function new(virtual pal_fl_if vif, int side, fl_model model);
    this.vif   = vif;
    this.side  = side;
    this.model = model;
  endfunction

  function void tick(longint now);
    if (vif.rst_n !== 1'b1 || was_reset) begin
      // The first edge after reset offers nothing either
      if (vif.rst_n === 1'b1 && vif.m_tvalid === 1'b1)
        model.fail(side, "m_axis_tvalid at the first edge after reset");
      beats = 0;
      was_reset = vif.rst_n !== 1'b1;
      return;
    end
    if (vif.m_tvalid !== 1'b1) begin
      if (beats != 0) model.fail(side, $sformatf("delivered flit stops after %0d beats", beats));
      beats = 0;
      return;
    end
    if (beats == 0) begin
      first_cycle = now;
      first_beats.push_back(now);
    end
    flit[512*beats+:512] = vif.m_tdata;
    if (vif.m_tlast !== (beats == 3))
      model.fail(side, $sformatf("m_axis_tlast %b on beat %0d", vif.m_tlast, beats));
    beats++;
    if (beats == 4) begin
      if (flit[2047:PAL_FL_PAYLOAD_BYTES*8] != 0)
        model.fail(side, "delivered bytes 236 to 255 not zero");
      model.post_deliver(side, flit[PAL_FL_PAYLOAD_BYTES*8-1:0], first_cycle);
      deliveries++;
      beats = 0;
    end
  endfunction
endclass

// APB master of one side
class fl_apb_agent;
  virtual pal_fl_if vif;
  int side;
  fl_model model;
  bit busy;
  bit done;
  bit req_write;
  bit [11:0] req_addr;
  bit [31:0] req_wdata;
  bit [31:0] rsp_data;
  bit rsp_err;
  int phase;
  bit release_next;
  longint done_cycle;

  function new(virtual pal_fl_if vif, int side, fl_model model);
    this.vif   = vif;
    this.side  = side;
    this.model = model;
  endfunction

  function void tick(longint now);
    if (vif.rst_n !== 1'b1 && !release_next) begin
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
      if (phase != 0) begin
        phase = 0;
        done = 1;
        rsp_err = 1;
      end
      return;
    end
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
        done_cycle = now;
        if (req_write && !rsp_err) model.post_write(side, req_addr, req_wdata, now);
      end
    endcase
    release_next = 0;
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
    if (err) model.fail(side, $sformatf("APB write to %03h answered with PSLVERR", addr));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data);
    bit err;
    transfer(0, addr, 0, data, err);
    if (err) model.fail(side, $sformatf("APB read of %03h answered with PSLVERR", addr));
  endtask
endclass
