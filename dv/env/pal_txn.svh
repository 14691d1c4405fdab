// Packet and channel error transactions

// One ingress packet
class pal_packet_item;
  int id;
  int side;
  int len_max;
  int gap_max;
  int be_max;

  rand int cls;
  rand int len;
  rand int gap;
  rand bit oversize;

  cell_t cells[];

  constraint c_class {cls inside {[0 : PAL_CLASSES - 1]};}
  constraint c_length {len inside {[1 : len_max]};}
  constraint c_gap {gap inside {[0 : gap_max]};}
  constraint c_oversize {oversize == (cls >= PAL_LOSSLESS && len > be_max);}

  function new(int side, int id);
    this.side = side;
    this.id = id;
    len_max = 4;
    gap_max = 0;
    be_max = PAL_RST_BE_MAX;
  endfunction

  // Size and fill the payload once the fields are drawn
  function void post_randomize();
    cells = new[len];
    foreach (cells[i]) cells[i] = make_cell(id, i, cls, side);
  endfunction

  function string describe();
    return $sformatf(
        "packet %0d class %0d, %0d cells, gap %0d%s",
        id,
        cls,
        len,
        gap,
        oversize ? ", over BE_MAX" : ""
    );
  endfunction
endclass

// One damage order for the channel
class pal_chan_error;
  rand err_kind_e kind;
  rand int side;
  rand pick_e pick;
  rand int count;
  rand int seq_low;
  rand int seq_high;
  rand int pick_class;
  rand int credit_class;
  rand int init_active;

  constraint c_side {side inside {[0 : SIDES - 1]};}
  constraint c_count {count == -1 || count inside {[1 : 8]};}
  constraint c_classes {
    pick_class inside {[0 : PAL_CLASSES - 1]};
    credit_class inside {[0 : PAL_CLASSES - 1]};
  }
  constraint c_seq {
    seq_low inside {[0 : 1023]};
    seq_high inside {[0 : 1023]};
    seq_low <= seq_high;
  }
  constraint c_init {init_active inside {[-1 : 1]};}
  // Header damage must reach the check it is meant for
  constraint c_pick {
    kind inside {ERR_TYPE, ERR_ACK, ERR_CREDIT} -> pick == PICK_NORMAL;
    kind == ERR_CLASS -> pick == PICK_MIDCELL;
    kind == ERR_EOP -> pick == PICK_EOP_ROOM;
    kind == ERR_BURST -> pick == PICK_ANY;
    pick != PICK_NONE;
    pick == PICK_INIT_ACK -> kind == ERR_DROP;
  }

  // A burst hits the next flits whatever else is armed
  constraint c_burst_count {
    kind == ERR_BURST ->
    count inside {[1 : 8]};
  }

  function string describe();
    return $sformatf("%s on flits from side %0d, pick %s, count %0d", kind.name(), side,
                     pick.name(), count);
  endfunction
endclass
