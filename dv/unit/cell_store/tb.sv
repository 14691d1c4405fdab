// Cell store test

`timescale 1ns / 1ps

module store_env #(
    parameter int CELLS      = 2048,
    parameter int CELL_W     = 11,
    parameter int BANKS      = 8,
    parameter int BANK_W     = 3,
    parameter int WRITE_WINS = 0,
    parameter int FREES      = 5,
    parameter int SEED       = 1
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  localparam int ROWS = CELLS / BANKS;
  localparam int ROW_W = CELL_W - BANK_W;
  localparam int RD_LAT = 3;

  logic                    rst_n;
  logic                    clear;
  logic                    wr_valid;
  logic [           511:0] wr_data;
  logic                    wr_ready;
  logic [      CELL_W-1:0] wr_cell;
  logic                    rd_valid;
  logic [      CELL_W-1:0] rd_cell;
  logic                    rd_ready;
  logic                    rd_data_valid;
  logic [           511:0] rd_data;
  logic [       FREES-1:0] free_valid;
  logic [FREES*CELL_W-1:0] free_cell;
  logic [        CELL_W:0] free_count;

  pal_cell_store #(
      .CELLS     (CELLS),
      .CELL_W    (CELL_W),
      .BANKS     (BANKS),
      .BANK_W    (BANK_W),
      .WRITE_WINS(WRITE_WINS),
      .FREES     (FREES)
  ) u_store (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .wr_valid     (wr_valid),
      .wr_data      (wr_data),
      .wr_ready     (wr_ready),
      .wr_cell      (wr_cell),
      .rd_valid     (rd_valid),
      .rd_cell      (rd_cell),
      .rd_ready     (rd_ready),
      .rd_data_valid(rd_data_valid),
      .rd_data      (rd_data),
      .free_valid   (free_valid),
      .free_cell    (free_cell),
      .free_count   (free_count)
  );

  // Reference model of the store
  bit             used     [CELLS];
  logic [511:0]   contents [CELLS];
  int             bank_free[BANKS];
  int             bank_pending[BANKS];
  int             total_free;
  int             used_list[$];
  logic [511:0]   expect_data[$];
  int             expect_cycle[$];
  int             cycle;
  int             mode;
  int             write_rate;
  int             read_rate;
  int             free_rate;
  int             reads_done;
  int             writes_done;
  int             steered;
  string          name;

  function automatic logic [511:0] random_cell();
    logic [511:0] d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  task automatic model_reset();
    for (int i = 0; i < CELLS; i++) used[i] = 0;
    for (int b = 0; b < BANKS; b++) begin
      bank_free[b] = ROWS;
      bank_pending[b] = 0;
    end
    total_free = CELLS;
    used_list.delete();
    expect_data.delete();
    expect_cycle.delete();
  endtask

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s: %s at cycle %0d", name, what, cycle);
    end
  endtask

  // Check this cycle's handshakes against the model, then drive the next inputs
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      int rd_bank;
      bit other_free;
      bit any_free;
      bit wr_fire;
      int cell_num;
      check(free_count == total_free, $sformatf("free_count %0d, model %0d", free_count, total_free));

      // A cell freed in the last cycle is counted but not yet offered
      rd_bank = rd_cell >> ROW_W;
      other_free = 0;
      any_free = 0;
      for (int b = 0; b < BANKS; b++) begin
        if (bank_free[b] > 0) any_free = 1;
        if (bank_free[b] > 0 && !(rd_valid && b == rd_bank)) other_free = 1;
      end
      for (int b = 0; b < BANKS; b++) begin
        bank_free[b] += bank_pending[b];
        bank_pending[b] = 0;
      end
      if (WRITE_WINS != 0) begin
        check(wr_ready == any_free, "wr_ready differs from any cell offered");
      end else begin
        check(wr_ready == other_free, "wr_ready differs from a free cell outside the read bank");
        check(rd_ready == 1'b1, "read refused on the transmit store");
      end

      wr_fire = wr_valid && wr_ready;
      if (wr_fire) begin
        cell_num = wr_cell;
        check(!used[cell_num], $sformatf("allocated used cell %0d", cell_num));
        if (rd_valid && (cell_num >> ROW_W) == rd_bank) begin
          check(WRITE_WINS != 0 && !other_free, "write took the read bank while another bank had room");
          check(!rd_ready, "read accepted in the bank the write took");
          steered++;
        end else if (WRITE_WINS != 0) begin
          check(rd_ready, "read refused without a bank conflict");
        end
      end else if (WRITE_WINS != 0) begin
        check(rd_ready, "read refused without a write");
      end

      // Reads see the contents before this cycle's write
      if (rd_valid && rd_ready) begin
        check(used[rd_cell], "read of a free cell issued by the testbench");
        expect_data.push_back(contents[rd_cell]);
        expect_cycle.push_back(cycle + RD_LAT);
        reads_done++;
      end

      if (wr_fire) begin
        used[cell_num] = 1;
        contents[cell_num] = wr_data;
        bank_free[cell_num>>ROW_W]--;
        total_free--;
        used_list.push_back(cell_num);
        writes_done++;
      end

      for (int f = 0; f < FREES; f++) begin
        if (free_valid[f]) begin
          cell_num = free_cell[f*CELL_W+:CELL_W];
          used[cell_num] = 0;
          bank_pending[cell_num>>ROW_W]++;
          total_free++;
        end
      end

      if (clear) begin
        for (int i = 0; i < CELLS; i++) used[i] = 0;
        for (int b = 0; b < BANKS; b++) begin
          bank_free[b] = ROWS;
          bank_pending[b] = 0;
        end
        total_free = CELLS;
        used_list.delete();
      end

      if (rd_data_valid) begin
        check(expect_data.size() > 0, "read data without a read");
        if (expect_data.size() > 0) begin
          check(expect_cycle[0] == cycle, "read latency is not three cycles");
          check(rd_data === expect_data[0], "read data mismatch");
          void'(expect_data.pop_front());
          void'(expect_cycle.pop_front());
        end
      end
    end
    drive();
  end

  // Next inputs, from flops like the callers
  task automatic drive();
    int pick;
    int n;
    bit taken[int];
    wr_valid   <= ($urandom_range(99) < write_rate);
    wr_data    <= random_cell();
    free_valid <= '0;
    clear      <= 1'b0;
    rd_valid   <= 1'b0;

    // Drop freed cells from the used list lazily
    n = used_list.size();
    for (int i = n - 1; i >= 0; i--) if (!used[used_list[i]]) used_list.delete(i);

    if (used_list.size() > 0 && $urandom_range(99) < read_rate) begin
      pick = used_list[$urandom_range(used_list.size() - 1)];
      // Aim at the fullest-free bank now and then to provoke conflicts
      if ($urandom_range(3) == 0) begin
        int best = 0;
        for (int b = 1; b < BANKS; b++) if (bank_free[b] > bank_free[best]) best = b;
        foreach (used_list[i]) if ((used_list[i] >> ROW_W) == best) begin
          pick = used_list[i];
          break;
        end
      end
      rd_valid <= 1'b1;
      rd_cell  <= pick[CELL_W-1:0];
    end

    for (int f = 0; f < FREES; f++) begin
      if (used_list.size() > 0 && $urandom_range(99) < free_rate) begin
        int idx = $urandom_range(used_list.size() - 1);
        if (!taken.exists(used_list[idx])) begin
          taken[used_list[idx]] = 1;
          free_valid[f] <= 1'b1;
          free_cell[f*CELL_W+:CELL_W] <= used_list[idx];
        end
      end
    end
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    cycle = 0;
    steered = 0;
    name = $sformatf("store %0d cells %0d banks write_wins %0d", CELLS, BANKS, WRITE_WINS);
    void'($urandom(SEED));
    rst_n = 0;
    wr_valid = 0;
    rd_valid = 0;
    rd_cell = '0;
    free_valid = '0;
    free_cell = '0;
    clear = 0;
    wr_data = '0;
    write_rate = 0;
    read_rate = 0;
    free_rate = 0;
    model_reset();
    repeat (3) @(posedge clk);

    // Write in the first cycle after reset
    write_rate = 100;
    read_rate = 60;
    free_rate = 0;
    @(negedge clk);
    rst_n = 1;
    wr_valid = 1;
    @(posedge clk);
    #1 check(writes_done == 1, "write in the first cycle after reset not taken");

    $display("%s: fill to full", name);
    read_rate = 90;
    repeat (CELLS + 200) @(posedge clk);
    check(total_free == 0, "store did not fill");

    $display("%s: random traffic near full", name);
    write_rate = 90;
    free_rate = 4;
    repeat (6000) @(posedge clk);

    $display("%s: random traffic half full", name);
    free_rate = 20;
    write_rate = 70;
    repeat (4000) @(posedge clk);

    $display("%s: drain and clear", name);
    write_rate = 0;
    free_rate = 40;
    repeat (800) @(posedge clk);
    write_rate = 60;
    free_rate = 10;
    repeat (300) @(posedge clk);
    @(negedge clk);
    clear = 1;
    @(negedge clk);
    clear = 0;
    repeat (500) @(posedge clk);

    $display("%s: reset under traffic", name);
    @(negedge clk);
    rst_n = 0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1;
    repeat (3000) @(posedge clk);
    $display("%s: %0d writes, %0d reads, %0d writes into the read bank", name, writes_done,
             reads_done, steered);
    done = 1;
  end

endmodule

module tb;

  logic clk = 0;
  always #1 clk = ~clk;

  logic tx_done;
  logic rx_done;
  int tx_passed;
  int tx_failed;
  int rx_passed;
  int rx_failed;

  store_env #(
      .CELLS(2048),
      .CELL_W(11),
      .BANKS(8),
      .BANK_W(3),
      .WRITE_WINS(0),
      .FREES(5),
      .SEED(11)
  ) u_tx (
      .clk(clk),
      .done(tx_done),
      .passed(tx_passed),
      .failed(tx_failed)
  );

  store_env #(
      .CELLS(1024),
      .CELL_W(10),
      .BANKS(4),
      .BANK_W(2),
      .WRITE_WINS(1),
      .FREES(1),
      .SEED(23)
  ) u_rx (
      .clk(clk),
      .done(rx_done),
      .passed(rx_passed),
      .failed(rx_failed)
  );

  initial begin
    wait (tx_done && rx_done);
    $display("%0d passed, %0d failed", tx_passed + rx_passed, tx_failed + rx_failed);
    if (tx_failed + rx_failed == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "cell store test timed out");
  end

endmodule
