// RAM wrapper test

// Single-port case against an associative-array model
module ram_sp_case #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 512,
    parameter int ADDR_W = 8,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  logic ce = 0;
  logic we = 0;
  logic [ADDR_W-1:0] addr = '0;
  logic [WIDTH-1:0] wdata = '0;
  wire [WIDTH-1:0] rdata;

  pal_ram_sp #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk(clk),
      .ce(ce),
      .we(we),
      .addr(addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] held;
  logic held_known = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [32*((WIDTH+31)/32)-1:0] value;
    for (int w = 0; w < (WIDTH + 31) / 32; w++) value[32*w+:32] = $urandom;
    return value[WIDTH-1:0];
  endfunction

  // Pick addresses from a small set half the time so reads meet recent writes
  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(0, 1)) return $urandom_range(0, 7) * (DEPTH / 8) + $urandom_range(0, 1);
    return $urandom_range(0, DEPTH - 1);
  endfunction

  initial begin
    done   = 0;
    passed = 0;
    failed = 0;
    @(posedge clk);
    for (int n = 0; n < CYCLES; n++) begin
      #1;
      ce = $urandom_range(0, 3) != 0;
      we = $urandom_range(0, 1);
      addr = random_addr();
      wdata = random_word();
      @(posedge clk);
      if (ce && we) model[addr] = wdata;
      else if (ce) begin
        held_known = model.exists(addr);
        if (held_known) held = model[addr];
      end
      #1;
      if (held_known) begin
        if (rdata !== held) begin
          failed++;
          $error("ram_sp %0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, held);
        end else passed++;
      end
    end
    done = 1;
  end

endmodule

// One-read one-write case; a read of the address written in the same cycle sees old data
module ram_1r1w_case #(
    parameter int DEPTH  = 2048,
    parameter int WIDTH  = 12,
    parameter int ADDR_W = 11,
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  logic ren = 0;
  logic wen = 0;
  logic [ADDR_W-1:0] raddr = '0;
  logic [ADDR_W-1:0] waddr = '0;
  logic [WIDTH-1:0] wdata = '0;
  wire [WIDTH-1:0] rdata;

  pal_ram_1r1w #(
      .DEPTH (DEPTH),
      .WIDTH (WIDTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk  (clk),
      .ren  (ren),
      .raddr(raddr),
      .rdata(rdata),
      .wen  (wen),
      .waddr(waddr),
      .wdata(wdata)
  );

  logic [WIDTH-1:0] model[int];
  logic [WIDTH-1:0] want;
  logic want_known;
  int same_cycle = 0;

  function automatic logic [WIDTH-1:0] random_word();
    logic [32*((WIDTH+31)/32)-1:0] value;
    for (int w = 0; w < (WIDTH + 31) / 32; w++) value[32*w+:32] = $urandom;
    return value[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    if ($urandom_range(0, 1)) return $urandom_range(0, 7) * (DEPTH / 8) + $urandom_range(0, 3);
    return $urandom_range(0, DEPTH - 1);
  endfunction

  initial begin
    done   = 0;
    passed = 0;
    failed = 0;
    @(posedge clk);
    for (int n = 0; n < CYCLES; n++) begin
      #1;
      ren   = $urandom_range(0, 3) != 0;
      wen   = $urandom_range(0, 3) != 0;
      waddr = random_addr();
      raddr = $urandom_range(0, 2) == 0 ? waddr : random_addr();
      wdata = random_word();
      @(posedge clk);
      want_known = ren && model.exists(raddr);
      if (want_known) want = model[raddr];
      if (ren && wen && raddr == waddr && want_known) same_cycle++;
      if (wen) model[waddr] = wdata;
      #1;
      if (want_known) begin
        if (rdata !== want) begin
          failed++;
          $error("ram_1r1w %0dx%0d: rdata %h at %0d, expected %h", DEPTH, WIDTH, rdata, raddr,
                 want);
        end else passed++;
      end
    end
    if (same_cycle < 50) begin
      failed++;
      $error("ram_1r1w %0dx%0d: only %0d same-address read and write cycles", DEPTH, WIDTH,
             same_cycle);
    end
    done = 1;
  end

endmodule

module tb;

  logic clk = 0;
  always #5 clk = ~clk;

  localparam int CASES = 8;
  logic done  [CASES];
  int   passed[CASES];
  int   failed[CASES];

  // Macro and flop sizes of each wrapper
  ram_sp_case #(
      .DEPTH (256),
      .WIDTH (512),
      .ADDR_W(8)
  ) u_sp_macro_wide (
      .clk(clk),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );
  ram_sp_case #(
      .DEPTH (512),
      .WIDTH (256),
      .ADDR_W(9)
  ) u_sp_macro_deep (
      .clk(clk),
      .done(done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );
  ram_sp_case #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_sp_flop (
      .clk(clk),
      .done(done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );
  ram_1r1w_case #(
      .DEPTH (2048),
      .WIDTH (12),
      .ADDR_W(11)
  ) u_1r1w_packed (
      .clk(clk),
      .done(done[3]),
      .passed(passed[3]),
      .failed(failed[3])
  );
  ram_1r1w_case #(
      .DEPTH (128),
      .WIDTH (80),
      .ADDR_W(7)
  ) u_1r1w_wide (
      .clk(clk),
      .done(done[4]),
      .passed(passed[4]),
      .failed(failed[4])
  );
  ram_1r1w_case #(
      .DEPTH (256),
      .WIDTH (64),
      .ADDR_W(8)
  ) u_1r1w_deep (
      .clk(clk),
      .done(done[5]),
      .passed(passed[5]),
      .failed(failed[5])
  );
  ram_1r1w_case #(
      .DEPTH (64),
      .WIDTH (64),
      .ADDR_W(6)
  ) u_1r1w_flop (
      .clk(clk),
      .done(done[6]),
      .passed(passed[6]),
      .failed(failed[6])
  );
  ram_1r1w_case #(
      .DEPTH (256),
      .WIDTH (16),
      .ADDR_W(8)
  ) u_1r1w_flop16 (
      .clk(clk),
      .done(done[7]),
      .passed(passed[7]),
      .failed(failed[7])
  );

  // Name the last macro of each macro-size case and the array of each
  // flop-size case. Elaboration fails if a wrapper took the other build.
  int macro_bits;
  int flop_bits;

  initial begin
    macro_bits = $bits(u_sp_macro_wide.u_ram.g_macro.g_row[0].g_col[1].u_macro.rd_out) +
        $bits(u_sp_macro_deep.u_ram.g_macro.g_row[1].g_col[0].u_macro.rd_out) +
        $bits(u_1r1w_packed.u_ram.g_macro.g_deep[3].g_col[0].u_macro.rdata_out) +
        $bits(u_1r1w_wide.u_ram.g_macro.g_deep[0].g_col[1].u_macro.rdata_out) +
        $bits(u_1r1w_deep.u_ram.g_macro.g_deep[1].g_col[0].u_macro.rdata_out);
    flop_bits = $bits(u_sp_flop.u_ram.g_flop.mem) + $bits(u_1r1w_flop.u_ram.g_flop.mem) +
        $bits(u_1r1w_flop16.u_ram.g_flop.mem);
  end

  int total_passed;
  int total_failed;
  string names[CASES] = '{
      "sp 256x512",
      "sp 512x256",
      "sp 64x64",
      "1r1w 2048x12",
      "1r1w 128x80",
      "1r1w 256x64",
      "1r1w 64x64",
      "1r1w 256x16"
  };

  initial begin
    $display("ram: macro builds %0d output bits, flop builds %0d bits", macro_bits, flop_bits);
    $display("ram: eight wrapper sizes, random reads and writes");
    wait (done[0] && done[1] && done[2] && done[3] && done[4] && done[5] && done[6] && done[7]);
    total_passed = 0;
    total_failed = 0;
    for (int c = 0; c < CASES; c++) begin
      $display("ram: %s: %0d passed, %0d failed", names[c], passed[c], failed[c]);
      total_passed += passed[c];
      total_failed += failed[c];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "ram: FAIL");
    $display("ram: PASS");
    $finish;
  end

endmodule
