// Round-robin arbiter test

module tb;

  logic clk = 0;
  logic rst_n = 1;
  int   passed = 0;
  int   failed = 0;

  always #5 clk = ~clk;

  logic [4:0] req5;
  logic [7:0] req8;
  logic advance5;
  logic advance8;
  wire [4:0] grant5;
  wire [7:0] grant8;
  wire grant_valid5;
  wire grant_valid8;

  pal_rr_arb #(
      .N(5)
  ) u_arb5 (
      .clk(clk),
      .rst_n(rst_n),
      .req(req5),
      .advance(advance5),
      .grant(grant5),
      .grant_valid(grant_valid5)
  );
  pal_rr_arb #(
      .N(8)
  ) u_arb8 (
      .clk(clk),
      .rst_n(rst_n),
      .req(req8),
      .advance(advance8),
      .grant(grant8),
      .grant_valid(grant_valid8)
  );

  // Model: first request after the last granted index, wrapping
  int last5 = 4;
  int last8 = 7;
  int waited8[8];
  int max_wait8 = 0;

  function automatic int expected(input int n, input int last, input logic [7:0] req);
    for (int k = 1; k <= n; k++) begin
      int i;
      i = (last + k) % n;
      if (req[i]) return i;
    end
    return -1;
  endfunction

  task automatic check_one(input int n, input int last, input logic [7:0] req,
                           input logic [7:0] grant, input logic grant_valid);
    int want;
    want = expected(n, last, req);
    if (grant_valid !== (want >= 0)) begin
      failed++;
      $error("arb%0d: grant_valid %b for requests %b", n, grant_valid, req);
    end else if (want >= 0 && grant !== (8'd1 << want)) begin
      failed++;
      $error("arb%0d: grant %b, expected index %0d (last %0d, requests %b)", n, grant, want, last,
             req);
    end else if (want < 0 && grant !== 0) begin
      failed++;
      $error("arb%0d: grant %b with no request", n, grant);
    end else if ($countones(grant) > 1 || (grant & ~req) != 0) begin
      failed++;
      $error("arb%0d: grant %b not one-hot within requests %b", n, grant, req);
    end else begin
      passed++;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      check_one(5, last5, {3'b0, req5}, {3'b0, grant5}, grant_valid5);
      check_one(8, last8, req8, grant8, grant_valid8);
      if (advance5 && grant_valid5) last5 = $clog2(grant5);
      if (advance8 && grant_valid8) last8 = $clog2(grant8);

      // Fairness: a held request is served within eight advances
      for (int i = 0; i < 8; i++) begin
        if (req8[i] && advance8 && !grant8[i]) waited8[i]++;
        else if (grant8[i] && advance8 || !req8[i]) waited8[i] = 0;
        if (waited8[i] > max_wait8) max_wait8 = waited8[i];
      end
    end
  end

  logic hold_requests = 0;

  always @(posedge clk) begin
    #1;
    req5 <= $urandom;
    advance5 <= $urandom_range(0, 3) != 0;
    advance8 <= $urandom_range(0, 3) != 0;
    if (!hold_requests) req8 <= $urandom;
    else req8 <= req8 | $urandom;
    if (hold_requests && grant_valid8 && advance8) req8 <= (req8 & ~grant8) | $urandom;
  end

  initial begin
    req5 = 5'h1f;
    req8 = 8'hff;
    advance5 = 1;
    advance8 = 1;
    #1 rst_n = 0;
    repeat (2) @(posedge clk);
    #2 rst_n = 1;

    $display("arb: random requests");
    repeat (10000) @(posedge clk);
    $display("arb: %0d passed, %0d failed", passed, failed);

    $display("arb: held requests, fairness");
    for (int i = 0; i < 8; i++) waited8[i] = 0;
    hold_requests = 1;
    repeat (10000) @(posedge clk);
    $display("arb: longest wait %0d advances", max_wait8);
    if (max_wait8 > 7) begin
      failed++;
      $error("arb: a held request waited %0d advances", max_wait8);
    end

    $display("arb: reset under traffic");
    #2 rst_n = 0;
    last5 = 4;
    last8 = 7;
    @(posedge clk);
    #2 rst_n = 1;
    repeat (1000) @(posedge clk);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "arb: FAIL");
    $display("arb: PASS");
    $finish;
  end

endmodule
