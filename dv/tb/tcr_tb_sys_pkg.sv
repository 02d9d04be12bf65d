package tcr_tb_sys_pkg;

  localparam int SYS_SYMBOLS = 3440;
  localparam int SYS_CAP_MAX = 40;

  // Cycles from a sector's last symbol to its first beat when trial 0 decodes
  // it and nothing else is decoding or waiting to be output
  localparam longint SYS_QUICK_DECODE_MAX = 16 + 2280 + 1;

  // Worst decode with a full table of suspect entries
  localparam longint SYS_DECODE_MAX = 61_580;

  // Retry decoder table of the tests: margin 4, window 1, plain and suspect
  // pairs at k 36 and 30, then plain 24 and suspect 20.
  localparam int SYS_MARGIN = 4;
  localparam int SYS_WINDOW = 1;
  localparam int SYS_COUNT = 6;
  localparam int SYS_TABLE_K[8] = '{36, 36, 30, 30, 24, 20, 0, 0};
  localparam int SYS_TABLE_SUSPECT = 'b0010_1010;

  // RETRY DECODER MODEL
  import "DPI-C" function int tcr_rm_sector_clean(input int seed);
  import "DPI-C" function void tcr_rm_sector_free(input int h);
  import "DPI-C" function int tcr_rm_get_sym(input int h, input int p);
  import "DPI-C" function void tcr_rm_set_sym(input int h, input int p, input int packed_symbol);
  import "DPI-C" function void tcr_rm_decode(
    input int h,
    input int cap,
    input int margin,
    input int window,
    input int count,
    input longint table_k,
    input int table_suspect
  );
  import "DPI-C" function int tcr_rm_out_byte(input int h, input int i);
  import "DPI-C" function int tcr_rm_fail(input int h);
  import "DPI-C" function int tcr_rm_corrected(input int h);
  import "DPI-C" function int tcr_rm_k_total(input int h);
  import "DPI-C" function int tcr_rm_iterations(input int h);
  import "DPI-C" function int tcr_rm_trials(input int h);
  import "DPI-C" function int tcr_rm_recovered(input int h);

endpackage
