// Die driver of one bridge: ingress source, egress ready and XOFF

class pal_die_driver;
  pal_env env;
  int side;
  string name;
  virtual pal_die_if vif;
  pal_reset_agent rst;
  pal_traffic_cfg traffic;
  pal_sink_cfg sink;

  // Credits the die holds, and the packet each class is sending
  int credit[PAL_CLASSES];
  int held[PAL_CLASSES];
  int cap_limit[PAL_CLASSES];
  pal_packet_item packet[PAL_CLASSES];
  int index[PAL_CLASSES];
  int gap_left[PAL_CLASSES];
  int budget[PAL_CLASSES];
  int next_id;
  int first_class;
  bit stop;
  int packets_started;

  // XOFF the sink drives, and the changes of the toggling profile
  bit [7:0] xoff_mask;
  int xoff_wait;
  int xoff_changes;

  function new(pal_env env, int side, string name, virtual pal_die_if vif, pal_reset_agent rst);
    this.env = env;
    this.side = side;
    this.name = name;
    this.vif = vif;
    this.rst = rst;
    traffic = new();
    sink = new();
    first_class = PAL_LOSSLESS;
    foreach (index[c]) begin
      index[c] = -1;
      budget[c] = -1;
      cap_limit[c] = PAL_RST_CREDIT_CAP;
    end
  endfunction

  // The bridge is in reset: the die forgets its credits and open packets
  function void on_reset();
    vif.s_tvalid <= 0;
    foreach (credit[c]) begin
      credit[c] = 0;
      held[c] = 0;
      index[c] = -1;
      gap_left[c] = 0;
    end
  endfunction

  // Directed XOFF
  function void hold_xoff(bit [7:0] mask);
    sink.xoff_mode = XOFF_HOLD;
    xoff_mask = mask;
    sink.xoff_hold = mask;
  endfunction

  function void hold_xoff_class(int cls, bit value);
    bit [7:0] mask;
    mask = xoff_mask;
    mask[cls] = value;
    hold_xoff(mask);
  endfunction

  // Take a new sink profile
  function void apply_sink();
    if (sink.xoff_mode == XOFF_HOLD) xoff_mask = sink.xoff_hold;
    xoff_wait = 0;
  endfunction

  // Let a class start a number of packets, -1 without limit
  function void allow_packets(int cls, int count);
    budget[cls] = count;
  endfunction

  // Start or continue the packet of a class on the ingress
  function void present(int which);
    cell_t word;
    bit last;
    if (index[which] < 0) begin
      pal_packet_item item;
      if (budget[which] > 0) budget[which]--;
      item = new(side, next_id++);
      item.len_max = traffic.len_max[which];
      item.gap_max = traffic.gap_max;
      item.be_max = env.sb[side].be_max;
      if (!item.randomize() with {cls == which;})
        env.fail($sformatf("%s packet of class %0d failed to randomize", name, which));
      packet[which] = item;
      index[which]  = 0;
      packets_started++;
    end
    word = packet[which].cells[index[which]];
    last = (index[which] == packet[which].len - 1);
    if (which < PAL_LOSSLESS && credit[which] > 0) credit[which]--;
    vif.s_tvalid <= 1;
    vif.s_tdata <= word;
    vif.s_tid <= which[2:0];
    vif.s_tlast <= last;
  endfunction

  function bit wants(int cls);
    if (cls < PAL_LOSSLESS && credit[cls] == 0 && !traffic.uncredited[cls]) return 0;
    if (index[cls] < 0) begin
      if (stop || budget[cls] == 0 || gap_left[cls] > 0) return 0;
      if ($urandom_range(99) >= traffic.rate[cls]) return 0;
    end else if (traffic.rate[cls] > 0 && $urandom_range(99) >= traffic.rate[cls]) return 0;
    return 1;
  endfunction

  function void step();
    bit busy;
    int candidates[$];

    // Credits from the bridge
    if (vif.rst_n && vif.credit_valid && vif.credit_class < PAL_LOSSLESS)
      credit[vif.credit_class]++;
    foreach (gap_left[c]) if (index[c] < 0 && gap_left[c] > 0) gap_left[c]--;

    // Beat on the ingress: taken, or still waiting
    busy = 0;
    if (vif.rst_n && vif.s_tvalid) begin
      if (vif.s_tready) begin
        int cls;
        cls = vif.s_tid;
        if (vif.s_tlast) begin
          index[cls] = -1;
          gap_left[cls] = packet[cls].gap;
        end else index[cls]++;
      end else busy = 1;
    end

    // Next beat; the first cycle after a reset gets a beat of first_class,
    // best-effort unless a test asks otherwise
    if (!busy) begin
      vif.s_tvalid <= 0;
      if (rst.releasing && rst.first_access) present(first_class);
      else if (!rst.releasing) begin
        foreach (credit[c]) if (wants(c)) candidates.push_back(c);
        if (candidates.size() > 0) present(candidates[$urandom_range(candidates.size()-1)]);
      end
    end

    // Credits the die holds, the presented beat included
    for (int c = 0; c < PAL_LOSSLESS; c++) begin
      held[c] = credit[c];
      if (credit[c] > cap_limit[c])
        env.fail($sformatf(
                 "%s die holds %0d class %0d credits, cap %0d", name, credit[c], c, cap_limit[c]));
    end

    // Egress ready and XOFF
    vif.m_tready <= rst.releasing || ($urandom_range(99) < sink.ready_pct);
    if (sink.xoff_mode == XOFF_TOGGLE) begin
      if (xoff_wait == 0) begin
        xoff_mask = 8'($urandom) & sink.xoff_classes;
        xoff_wait = sink.period_min + $urandom_range(sink.period_max - sink.period_min);
        xoff_changes++;
      end else xoff_wait--;
    end
    vif.m_xoff <= xoff_mask;
  endfunction
endclass
