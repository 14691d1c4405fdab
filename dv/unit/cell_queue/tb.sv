// Cell queue test

`timescale 1ns / 1ps

module tb;

  localparam int CELLS = 2048;
  localparam int CELL_W = 11;
  localparam int CLASSES = 8;
  localparam int LEN_W = CELL_W + 1;

  logic clk = 0;
  always #1 clk = ~clk;

  logic                            rst_n;
  logic                            clear;
  logic                            enq_valid;
  logic [                     2:0] enq_class;
  logic [              CELL_W-1:0] enq_cell;
  logic                            enq_eop;
  logic                            deq_valid;
  logic [                     2:0] deq_class;
  logic [                     2:0] deq_count;
  logic [           CLASSES*4-1:0] head_count;
  logic [    CLASSES*4*CELL_W-1:0] head_cell;
  logic [           CLASSES*4-1:0] head_eop;
  logic [    CLASSES*LEN_W-1:0]    q_len;

  pal_cell_queue #(
      .CELLS  (CELLS),
      .CELL_W (CELL_W),
      .CLASSES(CLASSES)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .enq_valid (enq_valid),
      .enq_class (enq_class),
      .enq_cell  (enq_cell),
      .enq_eop   (enq_eop),
      .deq_valid (deq_valid),
      .deq_class (deq_class),
      .deq_count (deq_count),
      .head_count(head_count),
      .head_cell (head_cell),
      .head_eop  (head_eop),
      .q_len     (q_len)
  );

  // Queue model: cell number and EOP per entry
  int model_cell[CLASSES][$];
  bit model_eop[CLASSES][$];
  bit in_use[CELLS];
  int free_pool[$];
  int passed = 0;
  int failed = 0;
  int cycle = 0;
  int enq_rate;
  int deq_rate;
  int sustain_class;
  int sustain_mode;
  int sustain_deqs;
  int sustain_wait;
  int last_deq_class;
  int enq_focus;
  int direct_checks;

  function automatic int hcount(int c);
    return head_count[c*4+:4];
  endfunction

  task automatic check(bit ok, string what);
    if (ok) passed++;
    else begin
      failed++;
      $error("cell queue: %s at cycle %0d", what, cycle);
    end
  endtask

  task automatic model_reset();
    for (int c = 0; c < CLASSES; c++) begin
      model_cell[c].delete();
      model_eop[c].delete();
    end
    free_pool.delete();
    for (int i = 0; i < CELLS; i++) begin
      in_use[i] = 0;
      free_pool.push_back(i);
    end
    free_pool.shuffle();
    direct_class = -1;
  endtask

  // Outputs must match the model before this cycle's operations
  task automatic check_outputs();
    for (int c = 0; c < CLASSES; c++) begin
      int n = hcount(c);
      int len = model_cell[c].size();
      check(q_len[c*LEN_W+:LEN_W] == len, $sformatf("class %0d q_len %0d, model %0d", c,
                                                   q_len[c*LEN_W+:LEN_W], len));
      check(n <= 8 && n <= len, $sformatf("class %0d head count %0d with %0d queued", c, n, len));
      for (int k = 0; k < 4; k++) begin
        if (k < n) begin
          check(head_cell[(c*4+k)*CELL_W+:CELL_W] == model_cell[c][k] &&
                head_eop[c*4+k] == model_eop[c][k],
                $sformatf("class %0d entry %0d is %0d/%0d, model %0d/%0d", c, k,
                          head_cell[(c*4+k)*CELL_W+:CELL_W], head_eop[c*4+k],
                          model_cell[c][k], model_eop[c][k]));
        end
      end
    end
  endtask

  int direct_class;
  int direct_expect;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && !clear) begin
      check_outputs();
      if (direct_class >= 0) begin
        check(hcount(direct_class) >= direct_expect, "direct enqueue not visible in the next cycle");
        direct_checks++;
      end
      direct_class = -1;

      // Apply this cycle's operations to the model
      if (deq_valid) begin
        check(deq_count >= 1 && deq_count <= hcount(deq_class), "testbench dequeue beyond head count");
        for (int k = 0; k < deq_count; k++) begin
          in_use[model_cell[deq_class][0]] = 0;
          free_pool.push_back(model_cell[deq_class][0]);
          void'(model_cell[deq_class].pop_front());
          void'(model_eop[deq_class].pop_front());
        end
      end
      if (enq_valid) begin
        // A class whose whole queue is cached and has room takes the cell at once
        if (model_cell[enq_class].size() == hcount(enq_class) && hcount(enq_class) < 8) begin
          direct_class = enq_class;
          direct_expect = hcount(enq_class) + 1 - ((deq_valid && deq_class == enq_class) ? deq_count : 0);
        end
        model_cell[enq_class].push_back(enq_cell);
        model_eop[enq_class].push_back(enq_eop);
      end
    end else if (clear) begin
      model_reset();
      direct_class = -1;
    end
  end

  // Inputs change at the falling edge, from the state after the rising one
  always @(negedge clk) drive();

  task automatic drive();
    enq_valid <= 1'b0;
    deq_valid <= 1'b0;
    if (!rst_n || clear) return;

    // Enqueue a fresh cell
    if (free_pool.size() > 0 && $urandom_range(99) < enq_rate) begin
      int c = (enq_focus >= 0 && $urandom_range(3) != 0) ? enq_focus : $urandom_range(CLASSES - 1);
      int n = free_pool.pop_front();
      enq_valid <= 1'b1;
      enq_class <= c[2:0];
      enq_cell <= n[CELL_W-1:0];
      enq_eop <= $urandom_range(3) == 0;
      in_use[n] = 1;
    end

    if (sustain_mode != 0) begin
      // Four cells every four cycles, as a loaded packer takes them
      sustain_wait++;
      if (sustain_wait == 4) begin
        int c;
        sustain_wait = 0;
        if (sustain_mode == 1) c = sustain_class;
        else if (sustain_mode == 2) c = (last_deq_class + 1) % CLASSES;
        else c = $urandom_range(CLASSES - 1);
        if (model_cell[c].size() >= 4) begin
          check(hcount(c) >= 4, $sformatf("class %0d head cache has %0d cells at a loaded dequeue",
                                          c, hcount(c)));
          if (hcount(c) >= 4) begin
            deq_valid <= 1'b1;
            deq_class <= c[2:0];
            deq_count <= 3'd4;
            sustain_deqs++;
          end
        end
        last_deq_class = c;
      end
    end else if ($urandom_range(99) < deq_rate) begin
      int c = $urandom_range(CLASSES - 1);
      if (hcount(c) > 0) begin
        int most = hcount(c) < 4 ? hcount(c) : 4;
        deq_valid <= 1'b1;
        deq_class <= c[2:0];
        deq_count <= 3'($urandom_range(most - 1) + 1);
      end
    end
  endtask

  initial begin
    void'($urandom(5));
    rst_n = 0;
    clear = 0;
    enq_valid = 0;
    deq_valid = 0;
    enq_class = 0;
    enq_cell = 0;
    enq_eop = 0;
    deq_class = 0;
    deq_count = 0;
    enq_rate = 0;
    deq_rate = 0;
    sustain_mode = 0;
    sustain_wait = 0;
    sustain_deqs = 0;
    last_deq_class = 0;
    enq_focus = -1;
    direct_class = -1;
    direct_checks = 0;
    model_reset();
    repeat (3) @(posedge clk);

    // Enqueue in the first cycle after reset
    enq_rate = 100;
    @(negedge clk);
    rst_n = 1;
    #0.5;
    check(enq_valid == 1'b1, "no enqueue driven in the first cycle after reset");
    @(posedge clk);
    #0.5 check(hcount(enq_class) == 1, "enqueue in the first cycle after reset not visible");
    enq_rate = 60;
    deq_rate = 50;

    $display("cell queue: random enqueue and dequeue");
    repeat (20000) @(posedge clk);

    $display("cell queue: one class loaded, four cells every four cycles");
    deq_rate = 0;
    enq_rate = 100;
    enq_focus = 2;
    repeat (300) @(posedge clk);
    sustain_class = 2;
    sustain_mode = 1;
    repeat (4000) @(posedge clk);

    $display("cell queue: eight classes loaded in turn");
    enq_focus = -1;
    sustain_mode = 0;
    deq_rate = 0;
    repeat (800) @(posedge clk);
    sustain_mode = 2;
    repeat (3000) @(posedge clk);

    $display("cell queue: eight classes loaded in random order");
    sustain_mode = 3;
    repeat (3000) @(posedge clk);
    sustain_mode = 0;
    $display("cell queue: %0d loaded dequeues", sustain_deqs);

    $display("cell queue: drain");
    enq_rate = 10;
    deq_rate = 100;
    repeat (3000) @(posedge clk);

    $display("cell queue: clear");
    enq_rate = 50;
    deq_rate = 40;
    repeat (500) @(posedge clk);
    @(posedge clk);
    #0.5 clear = 1;
    @(posedge clk);
    #0.5 clear = 0;
    repeat (3000) @(posedge clk);

    $display("cell queue: reset under traffic");
    @(negedge clk);
    rst_n = 0;
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1;
    repeat (5000) @(posedge clk);

    $display("cell queue: %0d direct enqueue checks", direct_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "cell queue test timed out");
  end

endmodule
