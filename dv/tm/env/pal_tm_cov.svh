// Cover points of the traffic manager test plan

class tm_cov;
  int packets;
  int cuts[PAL_TM_CUT_COUNTERS];
  int drops;
  int xoff_rises;
  int pauses;
  int size_bin_hits[4];

  covergroup cg_packet with function sample (bit [2:0] cls, bit [2:0] port, int len, int kind);
    cp_class: coverpoint cls;
    cp_port: coverpoint port;
    cp_size: coverpoint len {
      bins under_60 = {[1 : 59]};
      bins from_60 = {[60 : 128]};
      bins from_129 = {[129 : 1518]};
      bins from_1519 = {[1519 : 9216]};
      bins above_9216 = {[9217 : $]};
    }
    cp_kind: coverpoint kind {bins kinds[] = {[0 : 3]};}
    x_class_size: cross cp_class, cp_size;
  endgroup

  covergroup cg_event with function sample (int what, int index);
    cp_what: coverpoint what {
      bins cut = {0};
      bins drop = {1};
      bins xoff = {2};
      bins pause = {3};
    }
    cp_index: coverpoint index {bins index[] = {[0 : 7]};}
    x_what_index: cross cp_what, cp_index;
  endgroup

  function new();
    cg_packet = new();
    cg_event  = new();
  endfunction

  function void sample_packet(tm_pkt p);
    packets++;
    cg_packet.sample(p.cls, p.port, p.len, int'(p.kind));
    size_bin_hits[p.len < 60 ? 0 : p.len <= 128 ? 1 : p.len <= 1518 ? 2 : 3]++;
  endfunction

  function void sample_cut(int cause);
    cuts[cause]++;
    cg_event.sample(0, cause);
  endfunction

  function void sample_drop(int c);
    drops++;
    cg_event.sample(1, c);
  endfunction

  function void sample_xoff(int c);
    xoff_rises++;
    cg_event.sample(2, c);
  endfunction

  function void sample_pause(int i);
    pauses++;
    cg_event.sample(3, i % 8);
  endfunction

  function void report(string test);
    $display("cover: %s packets %0d (sizes 1-59 %0d, 60-128 %0d, 129-1518 %0d, 1519+ %0d)", test,
             packets, size_bin_hits[0], size_bin_hits[1], size_bin_hits[2], size_bin_hits[3]);
    $display("cover: %s cuts abort %0d oversize %0d keep %0d lossy %0d overrun %0d, drops %0d, xoff rises %0d, pauses %0d",
             test, cuts[0], cuts[1], cuts[2], cuts[3], cuts[4], drops, xoff_rises, pauses);
  endfunction
endclass
