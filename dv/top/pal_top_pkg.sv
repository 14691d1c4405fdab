// Top-level scoreboard

package pal_top_pkg;

  import pal_link_pkg::*;

  localparam bit [7:0] CELL_MAGIC = 8'h5A;

  // Cell tag fields in the first eight bytes of every word
  function automatic cell_t make_cell(int id, int index, int cls, int side);
    cell_t word;
    for (int w = 2; w < PAL_CELL_BITS / 32; w++) word[32*w+:32] = $urandom;
    word[31:0] = id;
    word[47:32] = index[15:0];
    word[50:48] = cls[2:0];
    word[51] = side[0];
    word[55:52] = 4'h0;
    word[63:56] = CELL_MAGIC;
    return word;
  endfunction

  function automatic int cell_id(cell_t word);
    return word[31:0];
  endfunction

  function automatic int cell_index(cell_t word);
    return word[47:32];
  endfunction

  function automatic int cell_class(cell_t word);
    return word[50:48];
  endfunction

  class pal_packet;
    int id;
    int cls;
    cell_t cells[$];
    bit closed;
    bit cut;
    bit oversize;
    bit sent;
    bit loss_ok;
    int delivered;
    longint first_cycle;
  endclass

  // One direction: ingress of one bridge to egress of the other
  class pal_scoreboard;
    string name;
    int errors;
    pal_packet q[PAL_CLASSES][$];
    pal_packet ingress_open[PAL_CLASSES];
    pal_packet egress_open[PAL_CLASSES];
    pal_packet by_id[int];
    pal_packet every_id[int];

    int ingress_cells[PAL_CLASSES];
    int delivered_cells[PAL_CLASSES];
    int delivered_packets[PAL_CLASSES];
    int lost_packets[PAL_CLASSES];
    int lost_lossless;
    int aborts;
    int abort_allowed[PAL_CLASSES];
    int be_max;
    int oversize_packets;
    int undelivered_cells;

    function new(string name);
      this.name = name;
      errors = 0;
      lost_lossless = 0;
      aborts = 0;
      be_max = 32;
      oversize_packets = 0;
      for (int c = 0; c < PAL_CLASSES; c++) begin
        ingress_cells[c] = 0;
        delivered_cells[c] = 0;
        delivered_packets[c] = 0;
        lost_packets[c] = 0;
        abort_allowed[c] = 0;
        ingress_open[c] = null;
        egress_open[c] = null;
      end
    endfunction

    function void fail(string msg);
      errors++;
      $error("%s scoreboard: %s", name, msg);
    endfunction

    // Beat taken at the ingress
    function void ingress(int c, cell_t word, bit last, longint cycle);
      pal_packet p;
      p = ingress_open[c];
      if (p == null) begin
        p = new();
        p.id = cell_id(word);
        p.cls = c;
        p.first_cycle = cycle;
        q[c].push_back(p);
        by_id[p.id] = p;
        every_id[p.id] = p;
        ingress_open[c] = p;
      end
      if (p.oversize) begin
        if (last) ingress_open[c] = null;
        return;
      end
      p.cells.push_back(word);
      ingress_cells[c]++;

      // Cut a best-effort packet at BE_MAX cells and discard the rest
      if (!last && c >= PAL_LOSSLESS && p.cells.size() == be_max) begin
        p.oversize = 1;
        p.closed   = 1;
        oversize_packets++;
        return;
      end
      if (last) begin
        p.closed = 1;
        ingress_open[c] = null;
      end
    endfunction

    // A cell whose first slot left the sender
    function void note_sent(cell_t head);
      if (head[63:56] == CELL_MAGIC && by_id.exists(cell_id(head))) by_id[cell_id(head)].sent = 1;
    endfunction

    // A flush: only packets with a cell already sent may be lost, and those
    // within the next few cells of each class that the packer may have
    // taken without putting them on the wire yet
    function void mark_flush(int margin_cells);
      for (int c = 0; c < PAL_CLASSES; c++) begin
        int ahead;
        ahead = 0;
        for (int i = 0; i < q[c].size(); i++) begin
          if (q[c][i].sent) q[c][i].loss_ok = 1;
          else if (ahead < margin_cells) begin
            q[c][i].loss_ok = 1;
            ahead += (q[c][i].cells.size() > 0) ? q[c][i].cells.size() : 1;
          end
        end
        if (ingress_open[c] != null && ingress_open[c].sent) ingress_open[c].loss_ok = 1;
      end
    endfunction

    // Remove a packet that left or was lost
    function void retire(pal_packet p);
      for (int i = 0; i < q[p.cls].size(); i++)
      if (q[p.cls][i] == p) begin
        q[p.cls].delete(i);
        break;
      end
      by_id.delete(p.id);
    endfunction

    // Beat seen at the egress
    function void egress(int c, cell_t word, bit last, bit user);
      pal_packet p;
      int index;

      // Abort beat
      if (user) begin
        aborts++;
        if (!last) fail($sformatf("class %0d abort beat without TLAST", c));
        if (word != 0) fail($sformatf("class %0d abort beat with non-zero data", c));
        p = egress_open[c];
        if (p == null) fail($sformatf("class %0d abort beat with no packet open", c));
        else if (!p.loss_ok)
          fail($sformatf("class %0d abort beat on packet %0d without a flush or reset", c, p.id));
        else begin
          lost_packets[c]++;
          if (c < PAL_LOSSLESS) lost_lossless++;
          undelivered_cells += p.cells.size() - p.delivered;
          retire(p);
          egress_open[c] = null;
        end
        return;
      end

      if (word[63:56] != CELL_MAGIC || cell_class(word) != c) begin
        fail($sformatf("class %0d beat carries no cell of this class: %h", c, word[63:0]));
        return;
      end
      index = cell_index(word);
      p = egress_open[c];

      // First beat of a packet: every packet ahead of it was lost
      if (p == null) begin
        if (!by_id.exists(cell_id(word)) || by_id[cell_id(word)].cls != c) begin
          fail($sformatf(
               "class %0d cell of packet %0d index %0d was never sent or left twice",
               c,
               cell_id(
                   word
               ),
               index
               ));
          return;
        end
        p = by_id[cell_id(word)];
        if (index != 0) fail($sformatf("class %0d packet %0d starts at cell %0d", c, p.id, index));
        while (q[c].size() > 0 && q[c][0] != p) begin
          pal_packet gone;
          gone = q[c].pop_front();
          by_id.delete(gone.id);
          lost_packets[c]++;
          undelivered_cells += gone.cells.size();
          if (c < PAL_LOSSLESS) begin
            lost_lossless++;
            if (!gone.loss_ok)
              fail($sformatf(
                   "lossless class %0d packet %0d (%0d cells) lost", c, gone.id, gone.cells.size()
                   ));
          end
        end
        p.delivered = 0;
        egress_open[c] = p;
      end else if (cell_id(word) != p.id || index != p.delivered) begin
        fail($sformatf(
             "class %0d packet %0d expects cell %0d, got packet %0d cell %0d",
             c,
             p.id,
             p.delivered,
             cell_id(
                 word
             ),
             index
             ));
        return;
      end

      if (p.delivered >= p.cells.size()) begin
        fail($sformatf("class %0d packet %0d cell %0d left before it entered", c, p.id, p.delivered
             ));
        return;
      end
      if (word != p.cells[p.delivered])
        fail($sformatf("class %0d packet %0d cell %0d data differs", c, p.id, p.delivered));
      p.delivered++;
      delivered_cells[c]++;
      if (last != (p.closed && p.delivered == p.cells.size()))
        fail($sformatf(
             "class %0d packet %0d cell %0d TLAST %0d, expected %0d",
             c,
             p.id,
             p.delivered - 1,
             last,
             !last
             ));
      if (last) begin
        delivered_packets[c]++;
        retire(p);
        egress_open[c] = null;
      end
    endfunction

    // A flush or reset anywhere on the link: packets in flight may be lost
    function void mark_loss();
      for (int c = 0; c < PAL_CLASSES; c++)
      for (int i = 0; i < q[c].size(); i++) q[c][i].loss_ok = 1;
    endfunction

    // The source stopped a packet because its bridge was reset
    function void source_cut(int c);
      if (ingress_open[c] != null) begin
        ingress_open[c].cut = 1;
        ingress_open[c].loss_ok = 1;
        ingress_open[c] = null;
      end
    endfunction

    // The sink dropped its open packets because its bridge was reset
    function void sink_reset();
      for (int c = 0; c < PAL_CLASSES; c++)
      if (egress_open[c] != null) begin
        lost_packets[c]++;
        if (c < PAL_LOSSLESS) lost_lossless++;
        retire(egress_open[c]);
        egress_open[c] = null;
      end
    endfunction

    // Next lossless beat when it is fully determined
    function bit expect_next(int c, output cell_t word);
      pal_packet p;
      word = '0;
      if (c >= PAL_LOSSLESS) return 0;
      p = egress_open[c];
      if (p != null) begin
        if (p.loss_ok || p.delivered >= p.cells.size()) return 0;
        word = p.cells[p.delivered];
        return 1;
      end
      if (q[c].size() == 0 || q[c][0].loss_ok || q[c][0].cells.size() == 0) return 0;
      word = q[c][0].cells[0];
      return 1;
    endfunction

    // Packets still owed at the egress
    function int owed_lossless();
      int n = 0;
      for (int c = 0; c < PAL_LOSSLESS; c++)
      for (int i = 0; i < q[c].size(); i++) if (!q[c][i].loss_ok) n++;
      return n;
    endfunction

    function int owed_any();
      int n = 0;
      for (int c = 0; c < PAL_CLASSES; c++) n += q[c].size();
      return n;
    endfunction

    // Best-effort packets that never arrived and are no longer expected
    function int be_missing();
      int n = 0;
      for (int c = PAL_LOSSLESS; c < PAL_CLASSES; c++) n += q[c].size() + lost_packets[c];
      return n;
    endfunction

    function void final_check();
      for (int c = 0; c < PAL_CLASSES; c++) begin
        if (egress_open[c] != null)
          fail($sformatf(
               "class %0d packet %0d left open at the egress (%0d of %0d cells)",
               c,
               egress_open[c].id,
               egress_open[c].delivered,
               egress_open[c].cells.size()
               ));
        if (c < PAL_LOSSLESS)
          for (int i = 0; i < q[c].size(); i++)
          if (!q[c][i].loss_ok && q[c][i].closed)
            fail($sformatf("lossless class %0d packet %0d never delivered", c, q[c][i].id));
      end
    endfunction

    function string summary();
      int cells = 0;
      int packets = 0;
      int lost = 0;
      for (int c = 0; c < PAL_CLASSES; c++) begin
        cells += delivered_cells[c];
        packets += delivered_packets[c];
        lost += lost_packets[c];
      end
      return $sformatf(
          "%s: %0d cells in %0d packets delivered, %0d packets lost (%0d lossless, %0d cells undelivered), %0d aborts",
          name,
          cells,
          packets,
          lost,
          lost_lossless,
          undelivered_cells,
          aborts
      );
    endfunction
  endclass

endpackage
