// APB master of one bridge

class pal_apb_agent;
  typedef struct {
    bit write;
    bit [11:0] addr;
    bit [31:0] wdata;
    int id;
  } request_t;

  pal_env env;
  int side;
  string name;
  virtual pal_apb_if vif;
  pal_reset_agent rst;

  request_t queue[$];
  request_t current;
  int state;
  int next_id;
  bit [31:0] rdata[int];
  bit err[int];
  longint start_cycle[int];
  longint last_start;

  function new(pal_env env, int side, string name, virtual pal_apb_if vif, pal_reset_agent rst);
    this.env  = env;
    this.side = side;
    this.name = name;
    this.vif  = vif;
    this.rst  = rst;
  endfunction

  function void on_reset();
    state = 0;
    vif.psel <= 0;
    vif.penable <= 0;
  endfunction

  // Setup, access, then completion when PREADY is high
  function void step(longint cycle);
    case (state)
      0:
      if (queue.size() > 0 && (vif.rst_n || rst.releasing)) begin
        current = queue.pop_front();
        vif.psel <= 1;
        vif.penable <= 0;
        vif.pwrite <= current.write;
        vif.paddr <= current.addr;
        vif.pwdata <= current.wdata;
        start_cycle[current.id] = cycle;
        last_start = cycle;
        state = 1;
      end else vif.psel <= 0;
      1: begin
        vif.penable <= 1;
        state = 2;
      end
      2:
      if (vif.pready) begin
        rdata[current.id] = vif.prdata;
        err[current.id]   = vif.pslverr;
        vif.psel <= 0;
        vif.penable <= 0;
        state = 0;
      end
      default: state = 0;
    endcase
  endfunction

  task access (bit write, bit [11:0] addr, bit [31:0] wdata, output bit [31:0] data,
               output bit error);
    request_t req;
    int id;
    id = next_id++;
    req.write = write;
    req.addr = addr;
    req.wdata = wdata;
    req.id = id;
    queue.push_back(req);
    while (!err.exists(id)) @(posedge vif.clk);
    data  = rdata[id];
    error = err[id];
    rdata.delete(id);
    err.delete(id);
    start_cycle.delete(id);
  endtask

  task write(bit [11:0] addr, bit [31:0] data, bit expect_err = 0);
    bit [31:0] unused;
    bit error;
    access (1, addr, data, unused, error);
    if (error != expect_err)
      env.fail($sformatf(
               "%s write %03h = %0h: PSLVERR %0d, expected %0d", name, addr, data, error, expect_err
               ));
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit error;
    access (0, addr, 0, data, error);
    if (error != expect_err)
      env.fail($sformatf("%s read %03h: PSLVERR %0d, expected %0d", name, addr, error, expect_err));
  endtask

  task expect_value(bit [11:0] addr, bit [31:0] want, bit [31:0] mask = '1);
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) != (want & mask))
      env.fail($sformatf(
               "%s register %03h reads %0h, expected %0h", name, addr, data & mask, want & mask));
  endtask

  task read_counter(int index, output int value);
    bit [31:0] data;
    read(PAL_REG_COUNTERS + 12'(4 * index), data);
    value = data;
  endtask

  task link_state(output int value);
    bit [31:0] data;
    read(PAL_REG_STATUS, data);
    value = data[PAL_STATUS_STATE_LSB+:PAL_LK_W];
  endtask
endclass
