// CRC slice and combine test

module tb;

  import "DPI-C" function int unsigned pal_zlib_crc32(
    input bit [2047:0] data,
    input int unsigned len
  );

  localparam int VECTORS = 2000;

  int passed = 0;
  int failed = 0;

  // Whole-length slices, each checked alone against zlib
  logic [31:0] crc_in;
  logic [2047:0] data;
  wire [31:0] out_64, out_56, out_128, out_120, out_4, out_240, out_32;

  pal_crc32_slice #(
      .BYTES(64)
  ) u_s64 (
      .crc_in(crc_in),
      .data(data[8*64-1:0]),
      .crc_out(out_64)
  );
  pal_crc32_slice #(
      .BYTES(56)
  ) u_s56 (
      .crc_in(crc_in),
      .data(data[8*56-1:0]),
      .crc_out(out_56)
  );
  pal_crc32_slice #(
      .BYTES(128)
  ) u_s128 (
      .crc_in(crc_in),
      .data(data[8*128-1:0]),
      .crc_out(out_128)
  );
  pal_crc32_slice #(
      .BYTES(120)
  ) u_s120 (
      .crc_in(crc_in),
      .data(data[8*120-1:0]),
      .crc_out(out_120)
  );
  pal_crc32_slice #(
      .BYTES(4)
  ) u_s4 (
      .crc_in(crc_in),
      .data(data[8*4-1:0]),
      .crc_out(out_4)
  );
  pal_crc32_slice #(
      .BYTES(240)
  ) u_s240 (
      .crc_in(crc_in),
      .data(data[8*240-1:0]),
      .crc_out(out_240)
  );
  pal_crc32_slice #(
      .BYTES(32)
  ) u_s32 (
      .crc_in(crc_in),
      .data(data[8*32-1:0]),
      .crc_out(out_32)
  );

  // Per-beat combine of a 256-byte flit
  logic [2047:0] flit;
  wire [31:0] beat0_crc, beat1_crc, beat2_crc, beat3_crc;
  wire [31:0] beat0_shifted, beat2_shifted;

  pal_crc32_slice #(
      .BYTES(64)
  ) u_b0 (
      .crc_in(32'hFFFFFFFF),
      .data(flit[0+:512]),
      .crc_out(beat0_crc)
  );
  pal_crc32_slice #(
      .BYTES(64)
  ) u_b1 (
      .crc_in(32'h0),
      .data(flit[512+:512]),
      .crc_out(beat1_crc)
  );
  pal_crc32_slice #(
      .BYTES(64)
  ) u_b2 (
      .crc_in(32'hFFFFFFFF),
      .data(flit[1024+:512]),
      .crc_out(beat2_crc)
  );
  pal_crc32_slice #(
      .BYTES(56)
  ) u_b3 (
      .crc_in(32'h0),
      .data(flit[1536+:448]),
      .crc_out(beat3_crc)
  );
  pal_crc32_shift #(
      .BYTES(64)
  ) u_sh0 (
      .crc_in (beat0_crc),
      .crc_out(beat0_shifted)
  );
  pal_crc32_shift #(
      .BYTES(56)
  ) u_sh2 (
      .crc_in (beat2_crc),
      .crc_out(beat2_shifted)
  );

  wire [31:0] crc0 = ~(beat0_shifted ^ beat1_crc);
  wire [31:0] crc1 = ~(beat2_shifted ^ beat3_crc);

  // Reference model: zlib over DPI
  function automatic bit [31:0] zlib_of(input bit [2047:0] bytes, input int len);
    return pal_zlib_crc32(bytes, len);
  endfunction

  function automatic bit [2047:0] random_bytes();
    bit [2047:0] value;
    for (int w = 0; w < 64; w++) value[32*w+:32] = $urandom;
    return value;
  endfunction

  task automatic check(input string name, input bit [31:0] got, input bit [31:0] want);
    if (got !== want) begin
      failed++;
      $error("%s: got %08h, expected %08h", name, got, want);
    end else begin
      passed++;
    end
  endtask

  // Length check from a preset of all ones
  task automatic check_len(input string name, input int len, input bit [31:0] got);
    bit [2047:0] masked;
    masked = data & ((2048'd1 << (8 * len)) - 1);
    check(name, ~got, zlib_of(masked, len));
  endtask

  initial begin
    bit [2047:0] low, high;
    bit [31:0] part;

    // Known value: "123456789" gives CBF43926
    data = '0;
    for (int i = 0; i < 9; i++) data[8*i+:8] = 8'h31 + i;
    if (pal_zlib_crc32(data, 9) !== 32'hCBF43926) begin
      $fatal(1, "zlib over DPI gives %08h for the check string", pal_zlib_crc32(data, 9));
    end

    $display("crc: slices from a preset of all ones, %0d vectors", VECTORS);
    crc_in = 32'hFFFFFFFF;
    for (int n = 0; n < VECTORS; n++) begin
      data = random_bytes();
      if (n == 0) data = '0;
      if (n == 1) data = '1;
      #1;
      check_len("slice 64", 64, out_64);
      check_len("slice 56", 56, out_56);
      check_len("slice 128", 128, out_128);
      check_len("slice 120", 120, out_120);
      check_len("slice 4", 4, out_4);
      check_len("slice 240", 240, out_240);
      check_len("slice 32", 32, out_32);
    end
    $display("crc: %0d passed, %0d failed so far", passed, failed);

    // Chain two slices through a random register: slice(s, A) then B equals
    // zlib of A||B when s is the register that zlib had after A
    $display("crc: chained slices from a random register");
    for (int n = 0; n < VECTORS / 4; n++) begin
      low = random_bytes();
      data = low;
      crc_in = 32'hFFFFFFFF;
      #1;
      part   = out_64;
      high   = random_bytes();
      data   = high;
      crc_in = part;
      #1;
      check("chain 64+120", ~out_120, zlib_of((high[8*120-1:0] << 512) | low[511:0], 184));
    end

    $display("crc: per-beat combine of random flits, %0d vectors", VECTORS);
    for (int n = 0; n < VECTORS; n++) begin
      flit = random_bytes();
      #1;
      check("crc0", crc0, zlib_of(flit & ((2048'd1 << 1024) - 1), 128));
      check("crc1", crc1, zlib_of((flit >> 1024) & ((2048'd1 << 960) - 1), 120));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "crc: FAIL");
    $display("crc: PASS");
    $finish;
  end

endmodule
