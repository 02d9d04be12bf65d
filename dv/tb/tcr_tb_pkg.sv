package tcr_tb_pkg;

  // REGISTER MAP
  localparam logic [13:0] REG_ID = 14'h000;
  localparam logic [13:0] REG_STATUS = 14'h004;
  localparam logic [13:0] REG_EVT_STICKY = 14'h008;
  localparam logic [13:0] REG_ZONE_VALID = 14'h010;
  localparam logic [13:0] REG_ZONE_COMMIT = 14'h014;
  localparam logic [13:0] REG_SYNC_QUAL = 14'h020;
  localparam logic [13:0] REG_SYNC_ACQ_LIMIT = 14'h024;
  localparam logic [13:0] REG_SYNC_WINDOW = 14'h028;
  localparam logic [13:0] REG_ERASE_CFG = 14'h02C;
  localparam logic [13:0] REG_LOOP_CFG = 14'h030;
  localparam logic [13:0] REG_TAP_CTRL = 14'h034;
  localparam logic [13:0] REG_SYNC_POS = 14'h040;
  localparam logic [13:0] REG_LOOP_FREQ = 14'h044;
  localparam logic [13:0] REG_EQ_GAIN = 14'h048;
  localparam logic [13:0] REG_EQ_DC = 14'h04C;
  localparam logic [13:0] REG_EQ_TAP = 14'h050;
  localparam logic [13:0] REG_CNT_CORRECTED = 14'h080;
  localparam logic [13:0] REG_CNT_ERASURES = 14'h084;
  localparam logic [13:0] REG_CNT_FAILED = 14'h088;
  localparam logic [13:0] REG_CNT_DELIVERED = 14'h08C;
  localparam logic [13:0] REG_CNT_TIMEOUT = 14'h090;
  localparam logic [13:0] REG_CNT_OVERRUN = 14'h094;
  localparam logic [13:0] REG_CNT_ABORT = 14'h098;
  localparam logic [13:0] REG_ZONE_SHADOW = 14'h1000;
  localparam logic [13:0] REG_ZONE_ACTIVE = 14'h1800;

  localparam logic [31:0] ID_VALUE = 32'h5443_5244;
  localparam logic [31:0] SYNC_QUAL_RESET = 32'h30;
  localparam logic [31:0] SYNC_ACQ_LIMIT_RESET = 32'h800;
  localparam logic [31:0] SYNC_WINDOW_RESET = 32'h200;
  localparam logic [31:0] ERASE_CFG_RESET = 32'h2826;

  function automatic logic [13:0] zone_addr(logic [13:0] base, int zone, int word, int dword);
    return base + 14'(32'h80 * zone + 32'h20 * word + 4 * dword);
  endfunction

  // EVENTS (index order of EVT_STICKY and of the twin's counts)
  localparam int EV_SYNC_FOUND = 0;
  localparam int EV_SYNC_TIMEOUT = 1;
  localparam int EV_SECTOR_END = 2;
  localparam int EV_ABORT = 3;
  localparam int EV_OVERRUN = 4;
  localparam int EV_ZONE_ERROR = 5;
  localparam int EVENTS = 6;

  function automatic string event_name(int kind);
    case (kind)
      EV_SYNC_FOUND: return "sync_found";
      EV_SYNC_TIMEOUT: return "sync_timeout";
      EV_SECTOR_END: return "sector_end";
      EV_ABORT: return "abort";
      EV_OVERRUN: return "overrun";
      default: return "zone_error";
    endcase
  endfunction

  // ZONE FIELDS (bit offsets into the 1,024-bit zone)
  localparam int FLD_OMEGA = 0;
  localparam int FLD_OMEGA_W = 26;
  localparam int FLD_START_PHASE = 26;
  localparam int FLD_START_PHASE_W = 24;
  localparam int FLD_KP_ACQ = 50;
  localparam int FLD_LOOP_SHIFT_W = 5;
  localparam int FLD_KP_TRK = 60;
  localparam int FLD_KI_TRK = 65;
  localparam int FLD_EQ_TAP = 70;  // tap t at FLD_EQ_TAP + FLD_EQ_TAP_W * t
  localparam int FLD_EQ_TAP_W = 10;
  localparam int FLD_EQ_GAIN = 170;
  localparam int FLD_EQ_GAIN_W = 10;
  localparam int FLD_EQ_DC = 180;
  localparam int FLD_EQ_DC_W = 8;
  localparam int FLD_LMS_SHIFT = 196;
  localparam int FLD_GAIN_SHIFT = 200;
  localparam int FLD_DC_SHIFT = 204;
  localparam int FLD_ADAPT_SHIFT_W = 4;

  // LOOP_CFG
  localparam logic [31:0] FREEZE_TIMING = 32'h1;
  localparam logic [31:0] FREEZE_EQ = 32'hE;  // gain, DC and LMS
  localparam int FIELD_BITS = 44_075;
  localparam int MARK_ERRORS_FOUND = 2;  // written mark errors that still match

  // SECTOR LAYOUT
  localparam int INTERLEAVES = 4;
  localparam int RS_LENGTH = 860;
  localparam int ERASE_LIMIT = 40;
  localparam int DATA_SYMBOLS = 3280;
  localparam int BLOCK_SYMBOLS = 16;
  localparam int EDC_BLOCKS = 215;

  typedef logic [255:0] zone_word_t;
  typedef logic [1023:0] zone_image_t;

  // TIMING CONSTANTS
  localparam longint START_DELAY = 20;  // rise cycle to ADC word holding sample 0
  localparam longint FLUSH = 8;
  localparam longint LATENCY = 1344;  // last-tap cycle of the last data bit to first beat
  localparam int SECTOR_BEATS = 512;
  localparam int SECTOR_BYTES = 4096;
  localparam int SECTOR_SYMBOLS = 3440;
  localparam int USER_BITS = 32_768;
  localparam int ZONE_CLEAR = 64;
  localparam longint FRAC_ONE = 64'd1 << 24;

  // WRITER AND CHANNEL
  import "DPI-C" function void tcr_chan_reset(input int seed);
  import "DPI-C" function void tcr_chan_set_channel(
    input real snr_db,
    input real density,
    input real fe_gain,
    input real fe_dc
  );
  import "DPI-C" function void tcr_chan_set_rate(input real omega, input real ppm);
  import "DPI-C" function longint tcr_chan_add_gap(input int bits);
  import "DPI-C" function longint tcr_chan_add_mtr_gap(input int bits);
  import "DPI-C" function longint tcr_chan_add_run(input int bits);
  import "DPI-C" function int tcr_chan_add_sector(input int preamble_bits, input int data_seed);
  import "DPI-C" function void tcr_chan_corrupt_symbol(
    input int sector,
    input int p,
    input int xor_value
  );
  import "DPI-C" function void tcr_chan_corrupt_mark(input int sector, input int bits);
  import "DPI-C" function void tcr_chan_set_codeword(input int sector, input int index, input int word);
  import "DPI-C" function void tcr_chan_fail_edc(input int sector, input int block);
  import "DPI-C" function void tcr_chan_add_burst(input longint first_bit, input int bits, input real sigma);
  import "DPI-C" function int tcr_chan_flip_block_end(input int sector, input int from_block);
  import "DPI-C" function void tcr_chan_write_2t(input longint first_bit, input int bits);
  import "DPI-C" function void tcr_chan_render(input real first_bit_sample);
  import "DPI-C" function longint tcr_chan_adc_word(input longint word);
  import "DPI-C" function longint tcr_chan_sector_bit(input int sector, input int which);
  import "DPI-C" function real tcr_chan_bit_sample(input longint track_bit);
  import "DPI-C" function int tcr_chan_user_byte(input int sector, input int i);
  import "DPI-C" function int unsigned tcr_chan_crc(input int sector);
  import "DPI-C" function int tcr_chan_disk_symbol(input int sector, input int p);
  import "DPI-C" function int tcr_chan_track_level(input longint track_bit);

  // BIT-EXACT TWIN
  import "DPI-C" function void tcr_twin_reset();
  import "DPI-C" function void tcr_twin_cycle(
    input int rst_n,
    input longint adc_word,
    input int read_gate,
    input int zone_sel,
    input int apb_write,
    input int paddr,
    input int unsigned pwdata,
    input int pstrb,
    input int pslverr,
    input int tlast_accepted,
    input int sync_found_seen
  );
  import "DPI-C" function int tcr_twin_pending();
  import "DPI-C" function void tcr_twin_pop();
  import "DPI-C" function longint tcr_twin_first_beat_cycle();
  import "DPI-C" function int tcr_twin_byte(input int i);
  import "DPI-C" function int tcr_twin_fail();
  import "DPI-C" function int tcr_twin_corrected();
  import "DPI-C" function int tcr_twin_erasures();
  import "DPI-C" function int tcr_twin_seq();
  import "DPI-C" function int tcr_twin_overrun_before();
  import "DPI-C" function int tcr_twin_erasure_count(input int interleave);
  import "DPI-C" function int tcr_twin_erasure_index(input int interleave, input int entry);
  import "DPI-C" function int tcr_twin_interleave_fail(input int interleave);
  import "DPI-C" function int tcr_twin_edc_failed(input int block);
  import "DPI-C" function int tcr_twin_received_symbol(input int p);
  import "DPI-C" function int tcr_twin_symbol_score(input int p);
  import "DPI-C" function int tcr_twin_symbol_candidate(input int p);
  import "DPI-C" function int tcr_twin_erase_cfg();
  import "DPI-C" function longint tcr_twin_first_bit();
  import "DPI-C" function int tcr_twin_event_count(input int kind);
  import "DPI-C" function longint tcr_twin_cycle_count();
  import "DPI-C" function longint tcr_twin_sync_pos();
  import "DPI-C" function longint tcr_twin_loop_freq();
  import "DPI-C" function int tcr_twin_eq_gain();
  import "DPI-C" function int tcr_twin_eq_dc();
  import "DPI-C" function int tcr_twin_eq_tap(input int t);
  import "DPI-C" function int tcr_twin_loop_settled();
  import "DPI-C" function longint tcr_twin_bit_cycle(input longint bit_index);
  import "DPI-C" function longint tcr_twin_sector_first_bit(input int mark);
  import "DPI-C" function real tcr_twin_sector_first_sample(input int mark);
  import "DPI-C" function longint tcr_twin_sector_last_tap(input int mark);
  import "DPI-C" function longint tcr_twin_last_tap_cycle();
  import "DPI-C" function longint tcr_twin_read_start();
  import "DPI-C" function longint tcr_twin_det_words();
  import "DPI-C" function int tcr_twin_det_nrz(input longint word);
  import "DPI-C" function real tcr_twin_read_bit_sample(input longint read_bit);

  // RANDOM NUMBERS
  // Drawn here rather than with $urandom so that one seed gives the same
  // stimulus in every simulator.
  class tcr_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function longint unsigned next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int range(int low, int high);
      longint unsigned span = longint'(high) - longint'(low) + 1;
      return low + int'((next() >> 11) % span);
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction

    function int data_seed();
      return int'(next() >> 34);
    endfunction
  endclass

endpackage
