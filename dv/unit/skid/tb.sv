// Skid buffer test

module tb;

  localparam int WIDTH = 24;

  logic clk = 0;
  logic rst_n = 1;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = ~clk;

  logic in_valid;
  logic in_ready;
  logic [WIDTH-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [WIDTH-1:0] out_data;

  pal_skid #(
      .WIDTH(WIDTH)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data)
  );

  // Source numbers its words so loss and duplication show as gaps
  logic [WIDTH-1:0] next_word;
  logic [WIDTH-1:0] expect_word;
  int in_rate = 50;
  int out_rate = 50;
  int transfers = 0;
  int full_rate_cycles = 0;
  logic steady = 0;
  int rates[5] = '{50, 100, 90, 20, 70};

  always @(posedge clk) begin
    if (rst_n) begin
      if (in_valid && in_ready) next_word <= next_word + 1;
      if (out_valid && out_ready) begin
        if (out_data !== expect_word) begin
          failed++;
          $error("skid: got word %0d, expected %0d", out_data, expect_word);
        end else begin
          passed++;
        end
        expect_word <= expect_word + 1;
        transfers++;
      end
      if (steady && in_valid && out_ready) begin
        if (!(in_ready && out_valid)) begin
          failed++;
          $error("skid: throughput lost with both sides always ready");
        end
        full_rate_cycles++;
      end
    end
  end

  always @(posedge clk) begin
    #1;
    in_valid <= ($urandom_range(
        0, 99
    ) < in_rate) || (in_valid && !in_ready && $urandom_range(
        0, 1
    ));
    out_ready <= ($urandom_range(0, 99) < out_rate);
  end

  assign in_data = next_word;

  initial begin
    in_valid = 1;
    out_ready = 1;
    next_word = 0;
    expect_word = 0;
    #1 rst_n = 0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1;
    for (int i = 0; i < 5; i++) begin
      in_rate  = rates[i];
      out_rate = (rates[i] == 100) ? 100 : $urandom_range(30, 100);
      if (rates[i] == 100) begin
        repeat (5) @(posedge clk);
        steady = 1;
      end
      repeat (4000) @(posedge clk);
      steady = 0;
      $display("skid: phase %0d (in %0d%%, out %0d%%) done, %0d transfers, %0d failed", i, in_rate,
               out_rate, transfers, failed);
    end

    $display("skid: reset under traffic");
    in_rate  = 60;
    out_rate = 60;
    #2 rst_n = 0;
    @(posedge clk);
    if (in_ready || out_valid) begin
      failed++;
      $error("skid: handshake active in reset");
    end
    next_word   = 0;
    expect_word = 0;
    #2 rst_n = 1;
    repeat (3000) @(posedge clk);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || transfers < 5000 || full_rate_cycles < 1000) $fatal(1, "skid: FAIL");
    $display("skid: PASS");
    $finish;
  end

endmodule
