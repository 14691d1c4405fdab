// Find-first-set testbench

module tb;

  int passed = 0;
  int failed = 0;

  logic [4:0] in5;
  logic [7:0] in8;
  logic [255:0] in256;
  wire found5, found8, found256;
  wire [2:0] index5, index8;
  wire [7:0] index256;

  pal_ffs #(
      .N(5),
      .W(3)
  ) u_ffs5 (
      .in(in5),
      .found(found5),
      .index(index5)
  );

  pal_ffs #(
      .N(8),
      .W(3)
  ) u_ffs8 (
      .in(in8),
      .found(found8),
      .index(index8)
  );

  pal_ffs #(
      .N(256),
      .W(8)
  ) u_ffs256 (
      .in(in256),
      .found(found256),
      .index(index256)
  );

  // Reference: lowest set bit by a linear scan
  function automatic int lowest(input logic [255:0] value, input int width);
    for (int i = 0; i < width; i++) if (value[i]) return i;
    return -1;
  endfunction

  task automatic compare(input string name, input int expect_index, input bit got_found,
                         input int got_index);
    bit ok;
    ok = (expect_index < 0) ? !got_found : (got_found && got_index == expect_index);
    if (ok) passed++;
    else begin
      failed++;
      $error("%s: expected %0d, found %0b index %0d", name, expect_index, got_found, got_index);
    end
  endtask

  initial begin
    // Check every value of the small sizes
    $display("ffs: exhaustive N=5 and N=8");
    for (int v = 0; v < 256; v++) begin
      in5 = v[4:0];
      in8 = v[7:0];
      #1;
      compare("N=5", lowest({251'd0, in5}, 5), found5, index5);
      compare("N=8", lowest({248'd0, in8}, 8), found8, index8);
    end

    // Check single bits, sparse and dense words at N=256
    $display("ffs: N=256 single bits and random words");
    for (int b = 0; b < 256; b++) begin
      in256 = 256'd1 << b;
      #1;
      compare("N=256 single", b, found256, index256);
    end
    in256 = '0;
    #1;
    compare("N=256 zero", -1, found256, index256);
    for (int r = 0; r < 20000; r++) begin
      for (int w = 0; w < 8; w++) in256[32*w+:32] = $urandom;
      if (r % 2 == 0) in256 &= {8{$urandom}} & {8{$urandom}} & {8{$urandom}};
      if (r % 4 == 1) in256 &= ~((256'd1 << ($urandom % 256)) - 1);
      #1;
      compare("N=256 random", lowest(in256, 256), found256, index256);
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ffs: FAIL");
    $display("ffs: PASS");
    $finish;
  end

endmodule
