// Reset of one bridge

class pal_reset_agent;
  int side;
  virtual pal_die_if vif;

  int left;
  bit first_access;
  bit in_reset;
  bit releasing;
  bit release_due;
  longint release_cycle;

  function new(int side, virtual pal_die_if vif);
    this.side = side;
    this.vif = vif;
    left = 10;
  endfunction

  // Hold the bridge in reset for a number of cycles
  function void start(int length, bit access_after);
    left = length + 1;
    first_access = access_after;
  endfunction

  // Let the bridge run from its start state, without reset
  function void run_free();
    left = 0;
    vif.rst_n = 1;
  endfunction

  // Count down at each rising edge; the last count marks the release
  function void step(longint cycle);
    in_reset  = (left > 0);
    releasing = (left == 1);
    if (left > 0) left--;
    if (in_reset && !releasing) vif.rst_n <= 0;
    if (releasing) release_cycle = cycle;
    release_due = releasing;
  endfunction

  function bit held();
    return in_reset && !releasing;
  endfunction

  function bit busy();
    return left > 0;
  endfunction

  // The reset ends between clock edges
  task run();
    forever begin
      @(negedge vif.clk);
      if (release_due) begin
        vif.rst_n <= 1;
        release_due = 0;
      end
    end
  endtask
endclass
