// FIFO test

module tb;

  localparam int WIDTH = 16;
  localparam int CYCLES = 20000;

  logic clk = 0;
  logic rst_n = 1;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = ~clk;

  task automatic fail(input string msg);
    failed++;
    $error("%s", msg);
  endtask


  logic clear;
  logic in_valid[2];
  logic in_ready[2];
  logic [WIDTH-1:0] in_data[2];
  logic out_valid[2];
  logic out_ready[2];
  logic [WIDTH-1:0] out_data[2];
  logic [3:0] count_4;
  logic [3:0] count_5;

  pal_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (4),
      .ADDR_W(3)
  ) u_fifo4 (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(in_valid[0]),
      .in_ready(in_ready[0]),
      .in_data(in_data[0]),
      .out_valid(out_valid[0]),
      .out_ready(out_ready[0]),
      .out_data(out_data[0]),
      .count(count_4)
  );

  pal_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (5),
      .ADDR_W(3)
  ) u_fifo5 (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .in_valid(in_valid[1]),
      .in_ready(in_ready[1]),
      .in_data(in_data[1]),
      .out_valid(out_valid[1]),
      .out_ready(out_ready[1]),
      .out_data(out_data[1]),
      .count(count_5)
  );

  logic [WIDTH-1:0] model[2][$];
  int depth[2] = '{4, 5};
  int pushes = 0;
  int pops = 0;
  int in_rate = 50;
  int out_rate = 50;
  int rates[4] = '{50, 90, 20, 70};

  // Check every cycle against the model, then update it
  always @(posedge clk) begin
    if (rst_n) begin
      for (int f = 0; f < 2; f++) begin
        int cnt;
        cnt = (f == 0) ? count_4 : count_5;
        if (cnt != model[f].size())
          fail($sformatf("fifo%0d: count %0d, model %0d", depth[f], cnt, model[f].size()));
        if (out_valid[f] !== (model[f].size() != 0))
          fail($sformatf(
               "fifo%0d: out_valid %b with %0d held", depth[f], out_valid[f], model[f].size()));
        if (out_valid[f] && out_data[f] !== model[f][0])
          fail($sformatf("fifo%0d: head %h, expected %h", depth[f], out_data[f], model[f][0]));
        else if (out_valid[f]) passed++;
        if (clear) begin
          model[f].delete();
        end else begin
          if (out_valid[f] && out_ready[f]) begin
            void'(model[f].pop_front());
            pops++;
          end
          if (in_valid[f] && in_ready[f]) begin
            model[f].push_back(in_data[f]);
            pushes++;
          end
        end
      end
    end
  end

  // Drive random stimulus after each edge
  always @(posedge clk) begin
    #1;
    clear <= ($urandom_range(0, 999) < 3);
    for (int f = 0; f < 2; f++) begin
      in_valid[f]  <= ($urandom_range(0, 99) < in_rate);
      in_data[f]   <= $urandom;
      out_ready[f] <= ($urandom_range(0, 99) < out_rate);
    end
  end

  initial begin
    clear = 0;
    for (int f = 0; f < 2; f++) begin
      in_valid[f]  = 1;
      out_ready[f] = 1;
      in_data[f]   = 0;
    end
    #1 rst_n = 0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1;
    $display("fifo: random traffic, %0d cycles per phase", CYCLES / 4);
    for (int i = 0; i < 4; i++) begin
      in_rate  = rates[i];
      out_rate = 100 - rates[i] / 2;
      repeat (CYCLES / 4) @(posedge clk);
      $display("fifo: phase %0d done, %0d pushes, %0d pops, %0d failed", i, pushes, pops, failed);
    end

    $display("fifo: reset under traffic");
    #2 rst_n = 0;
    model[0].delete();
    model[1].delete();
    repeat (2) @(posedge clk);
    if (in_ready[0] || in_ready[1] || out_valid[0] || out_valid[1])
      fail("fifo: handshake active in reset");
    #2 rst_n = 1;
    repeat (2000) @(posedge clk);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || pops < 1000) $fatal(1, "fifo: FAIL");
    $display("fifo: PASS");
    $finish;
  end

endmodule
