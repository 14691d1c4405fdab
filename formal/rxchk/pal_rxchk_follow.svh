// Receive checker proof shadow

  // Follow each flit to its outputs
  logic good_s2, dup_s2, flush_s2;
  logic good_d, dup_d, active_d;
  logic [SEQ_W-1:0] seq_s2, seq_d;
  logic [3:0] slots_s2, slots_d;
  logic [2:0] class_s2, class_d;
  wire active = lk_state == ACTIVE && !lk_flush && !flush_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      good_s2 <= 1'b0;
      dup_s2 <= 1'b0;
      flush_s2 <= 1'b0;
      good_d <= 1'b0;
      dup_d <= 1'b0;
      active_d <= 1'b0;
      seq_s2 <= '0;
      seq_d <= '0;
      slots_s2 <= '0;
      slots_d <= '0;
      class_s2 <= '0;
      class_d <= '0;
    end else begin
      good_s2 <= good_now;
      dup_s2 <= dup_now;
      flush_s2 <= lk_flush;
      seq_s2 <= h_seq;
      slots_s2 <= h_slots;
      class_s2 <= h_class;
      good_d <= good_s2 && active;
      dup_d <= dup_s2;
      active_d <= active;
      seq_d <= seq_s2;
      slots_d <= slots_s2;
      class_d <= class_s2;
    end
  end

  // Shadow of the accepted stream and the NAK episode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sh_next <= '0;
      sh_part_slots <= '0;
      sh_part_class <= '0;
      sh_nak_open <= 1'b0;
    end else begin
      if (lk_flush) begin
        sh_next <= '0;
        sh_part_slots <= '0;
        sh_part_class <= '0;
      end else if (rc_acc_valid) begin
        sh_next <= sh_next + 1'b1;
        sh_part_slots <= 2'(sh_part_slots + slots_d);
        sh_part_class <= class_d;
      end
      if (lk_flush || lk_relink) sh_nak_open <= 1'b0;
      else if (rc_nak_req) sh_nak_open <= 1'b1;
      else if (rc_acc_valid) sh_nak_open <= 1'b0;
    end
  end
