// Cell ownership and field take checkers

module pal_bridge_chk #(
    parameter int CELLS  = 2048,
    parameter int CELL_W = 11
) (
    input logic                clk,
    input logic                rst_n,
    input logic                adm_wr_fire,
    input logic [  CELL_W-1:0] adm_wr_cell,
    input logic [    CELL_W:0] adm_free_count,
    input logic                pk_deq_valid,
    input logic [         2:0] pk_deq_class,
    input logic [         2:0] pk_deq_count,
    input logic [8*4*CELL_W-1:0] adm_q_cell,
    input logic                pk_commit_valid,
    input logic [         1:0] pk_commit_start,
    input logic [         3:0] pk_commit_slots,
    input logic [5*CELL_W-1:0] pk_commit_cells,
    input logic [         3:0] rp_free_valid,
    input logic [4*CELL_W-1:0] rp_free_cell,
    input logic                pk_free_valid,
    input logic [  CELL_W-1:0] pk_free_cell
);

  typedef enum logic [1:0] {
    FREE,
    QUEUED,
    PACKER,
    FLIT
  } cell_state_t;

  cell_state_t state[CELLS];
  int free_cells;

  // Cells whose last slot the committed flit holds
  int touched;
  int held_cells;
  always_comb begin
    touched = (int'(pk_commit_start) + int'(pk_commit_slots) + 3) / 4;
    held_cells = touched;
    if (((int'(pk_commit_start) + int'(pk_commit_slots)) % 4) != 0) held_cells = touched - 1;
  end

  function automatic bit dequeued_now(int cell_num);
    if (!pk_deq_valid) return 0;
    for (int k = 0; k < pk_deq_count; k++)
      if (adm_q_cell[(pk_deq_class*4+k)*CELL_W+:CELL_W] == cell_num) return 1;
    return 0;
  endfunction

  // Each event must find its cell in the state it leaves
  logic bad_alloc;
  logic bad_deq;
  logic bad_commit;
  logic bad_rp_free;
  logic bad_pk_free;
  always_comb begin
    bad_alloc = adm_wr_fire && state[adm_wr_cell] != FREE;
    bad_deq = 0;
    bad_commit = 0;
    bad_rp_free = 0;
    bad_pk_free = 0;
    if (pk_deq_valid) begin
      for (int k = 0; k < pk_deq_count; k++)
        if (state[adm_q_cell[(pk_deq_class*4+k)*CELL_W+:CELL_W]] != QUEUED) bad_deq = 1;
    end
    if (pk_commit_valid) begin
      for (int k = 0; k < held_cells; k++) begin
        automatic int cell_num = pk_commit_cells[k*CELL_W+:CELL_W];
        if (state[cell_num] != PACKER && !dequeued_now(cell_num)) bad_commit = 1;
      end
    end
    for (int k = 0; k < 4; k++)
      if (rp_free_valid[k] && state[rp_free_cell[k*CELL_W+:CELL_W]] != FLIT) bad_rp_free = 1;
    if (pk_free_valid && state[pk_free_cell] != PACKER && !dequeued_now(pk_free_cell))
      bad_pk_free = 1;
  end

  // Apply the events in pipeline order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < CELLS; i++) state[i] <= FREE;
      free_cells <= CELLS;
    end else begin
      automatic int count = free_cells;
      if (adm_wr_fire) begin
        state[adm_wr_cell] <= QUEUED;
        count--;
      end
      if (pk_deq_valid) begin
        for (int k = 0; k < pk_deq_count; k++)
          state[adm_q_cell[(pk_deq_class*4+k)*CELL_W+:CELL_W]] <= PACKER;
      end
      if (pk_commit_valid) begin
        for (int k = 0; k < held_cells; k++) state[pk_commit_cells[k*CELL_W+:CELL_W]] <= FLIT;
      end
      for (int k = 0; k < 4; k++) begin
        if (rp_free_valid[k]) begin
          state[rp_free_cell[k*CELL_W+:CELL_W]] <= FREE;
          count++;
        end
      end
      if (pk_free_valid) begin
        state[pk_free_cell] <= FREE;
        count++;
      end
      free_cells <= count;
    end
  end

  a_alloc_free_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_alloc)
  else $error("pal_bridge: cell %0d allocated while not free", adm_wr_cell);

  a_deq_queued_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_deq)
  else $error("pal_bridge: dequeued cell was not queued");

  a_commit_packer_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_commit)
  else $error("pal_bridge: flit commits a cell that the packer does not hold");

  a_rp_free_flit_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_rp_free)
  else $error("pal_bridge: replay controller frees a cell that no unacked flit holds");

  a_pk_free_packer_cell :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_pk_free)
  else $error("pal_bridge: packer frees a cell that it does not hold");

  a_free_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) adm_free_count == free_cells)
  else $error("pal_bridge: store has %0d free cells, ownership model %0d", adm_free_count,
              free_cells);

endmodule

bind pal_bridge pal_bridge_chk #(
    .CELLS (PAL_TX_CELLS),
    .CELL_W(PAL_TX_CELL_W)
) u_pal_bridge_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .adm_wr_fire    (u_adm.wr_fire),
    .adm_wr_cell    (u_adm.wr_cell),
    .adm_free_count (u_adm.store_free_count),
    .pk_deq_valid   (pk_deq_valid),
    .pk_deq_class   (pk_deq_class),
    .pk_deq_count   (pk_deq_count),
    .adm_q_cell     (adm_q_cell),
    .pk_commit_valid(pk_commit_valid),
    .pk_commit_start(pk_commit_start),
    .pk_commit_slots(pk_commit_slots),
    .pk_commit_cells(pk_commit_cells),
    .rp_free_valid  (rp_free_valid),
    .rp_free_cell   (rp_free_cell),
    .pk_free_valid  (pk_free_valid),
    .pk_free_cell   (pk_free_cell)
);

// Fields taken by the coalescer against the flits on the wire
module pal_bridge_fields_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         lk_flush,
    input logic         pk_fields_take,
    input logic         take,
    input logic [  9:0] bound_ack,
    input logic [ 31:0] bound_cred,
    input logic         co_nak,
    input logic         phy_link_up,
    input logic         phy_tx_valid,
    input logic         phy_tx_flit_start,
    input logic [511:0] phy_tx_data,
    input logic         pk_flit_sent
);

  // INIT and INIT_ACK carry no slots and a nonzero subtype
  wire init_start = phy_tx_flit_start && phy_tx_data[27:24] == 4'd0 && phy_tx_data[23:21] != 3'd0;
  wire normal_start = phy_tx_flit_start && !init_start;

  logic taken_q;
  logic [31:0] cred_q;

  // Keep whether the flit on the wire took its fields, and the credit
  // field that the take applied
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= 1'b0;
      cred_q  <= '0;
    end else begin
      if (phy_tx_flit_start) taken_q <= take;
      if (take) cred_q <= bound_cred;
    end
  end

  // A take happens exactly at the edge that accepts a normal flit's header
  // beat, unless the fields were bound in a flush cycle
  a_take_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> normal_start && phy_link_up)
  else $error("pal_bridge: fields taken for a flit whose header beat the PHY did not accept");

  a_leave_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      normal_start && phy_link_up && !$past(lk_flush) |-> take)
  else $error("pal_bridge: PHY accepted a normal header beat without a take of its fields");

  // The wire carries the fields that the take applies
  a_take_header :
  assert property (@(posedge clk) disable iff (!rst_n)
      take |-> phy_tx_data[19:10] == bound_ack && phy_tx_data[20] == $past(co_nak))
  else $error("pal_bridge: header ack or NAK differs from the fields taken");

  a_take_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_flit_sent && taken_q |-> phy_tx_valid && phy_tx_data[416+:32] == cred_q)
  else $error("pal_bridge: credit field %h differs from the one taken, %h", phy_tx_data[416+:32],
              cred_q);

  c_take :
  cover property (@(posedge clk) disable iff (!rst_n) take);

  c_header_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) pk_fields_take ##1 !phy_tx_flit_start);

  c_start_refused :
  cover property (@(posedge clk) disable iff (!rst_n) normal_start && !phy_link_up);

endmodule

bind pal_bridge pal_bridge_fields_chk u_pal_bridge_fields_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lk_flush         (lk_flush),
    .pk_fields_take   (pk_fields_take),
    .take             (u_coal.take),
    .bound_ack        (u_coal.bound_ack),
    .bound_cred       ({1'b1, u_coal.bound1_class, u_coal.bound1_total,
                        1'b1, u_coal.bound0_class, u_coal.bound0_total}),
    .co_nak           (co_nak),
    .phy_link_up      (phy_link_up),
    .phy_tx_valid     (phy_tx_valid),
    .phy_tx_flit_start(phy_tx_flit_start),
    .phy_tx_data      (phy_tx_data),
    .pk_flit_sent     (pk_flit_sent)
);
