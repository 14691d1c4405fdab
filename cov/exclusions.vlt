`verilator_config

// Constant function, evaluated for a localparam while the design is
// elaborated and never at run time.
coverage_off -file "rtl/common/pal_crc32_shift.v" -lines 16-28

// Constant function, evaluated for a localparam while the design is
// elaborated and never at run time.
coverage_off -file "rtl/common/pal_crc32_slice.v" -lines 18-30

// Constant function, evaluated for a localparam while the design is
// elaborated and never at run time.
coverage_off -file "rtl/common/pal_ffs.v" -lines 13-24

// The default arm of the link state case. The state register only takes
// the five named codes, so the arm for the three unused codes cannot be
// reached.
coverage_off -file "rtl/lnk/pal_lnk.v" -lines 325

// Constant functions of the flit link's parity slice, evaluated for the
// localparam masks while the design is elaborated and never at run time.
coverage_off -file "rtl/flink/tx/pal_fl_par_slice.v" -lines 25-96

// Constant function, evaluated for a localparam while the design is
// elaborated and never at run time.
coverage_off -file "rtl/flink/enc/pal_fl_enc_tail.v" -lines 28-45

// The default arm of the flit link state case. The state register only
// takes the five named codes, so the arm for the three unused codes cannot
// be reached.
coverage_off -file "rtl/flink/lnk/pal_fl_lnk.v" -lines 405
