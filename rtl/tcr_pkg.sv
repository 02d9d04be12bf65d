// Widths, constants and zone-table field positions shared by every unit.
package tcr_pkg;

  // LANES AND SAMPLES
  localparam int unsigned LANES = 8;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned LANE_COUNT_W = $clog2(LANES + 1);  // 0 to 8 lanes
  localparam int unsigned ADC_W = 6;  // ADC sample, two's complement
  localparam int unsigned SAMPLE_W = 8;  // interpolator output, 4 LSB per ADC LSB
  localparam int unsigned EQ_W = 8;  // equalizer output
  localparam int unsigned REL_W = 4;  // reliability per bit
  localparam int unsigned TENT_W = 2;  // ternary tentative decision
  localparam int unsigned ZONES = 16;
  localparam int unsigned ZONE_W = 4;

  // Tentative decision codes
  localparam logic [TENT_W-1:0] TENT_ZERO = 2'b00;
  localparam logic [TENT_W-1:0] TENT_POS = 2'b01;
  localparam logic [TENT_W-1:0] TENT_NEG = 2'b11;

  // STREAM POSITION
  localparam int unsigned WORD_IDX_W = 24;  // valid words since the read start
  localparam int unsigned BIT_IDX_W = WORD_IDX_W + 3;

  // INTERPOLATOR AND NCO
  localparam int unsigned PHASES = 64;
  localparam int unsigned INTERP_TAPS = 8;
  localparam int unsigned INTERP_COEF_W = 10;  // each row sums to 256
  localparam int unsigned PHASE_W = $clog2(PHASES);
  localparam int unsigned NCO_FRAC_W = 24;
  // In a read's first word the positions reach 10 samples past the word start,
  // so they carry five integer bits.
  localparam int unsigned NCO_POS_W = 5 + NCO_FRAC_W;
  localparam int unsigned OMEGA_W = NCO_FRAC_W + 2;  // Q2.24 ADC samples per bit
  localparam int unsigned ITR_START_DELAY = 20;  // rise cycle to first ADC word used
  localparam int unsigned FLUSH_CYCLES = 8;
  localparam int unsigned RISE_REQ_DELAY = 1;  // rise cycle to snapshot request
  localparam int unsigned B2B_REQ_DELAY = 8;  // last-tap cycle to snapshot request, back-to-back
  localparam int unsigned LAST_REF_DELAY = 8;  // last-tap cycle to last_ref
  localparam int unsigned EQ_SWITCH_WORDS = 32;  // sector-start word to new equalizer fields
  localparam int unsigned DET_READY_READ = 16;  // first ready word of a read
  localparam int unsigned DET_READY_B2B = 48;  // sector-start word to first ready word

  // EQUALIZER
  localparam int unsigned EQ_TAPS = 10;
  localparam int unsigned EQ_COEF_W = 10;  // Q2.8
  localparam int unsigned EQ_GAIN_W = 10;  // unsigned Q2.8
  localparam int unsigned EQ_DC_W = 8;
  localparam int unsigned SLICE_W = 8;

  // DETECTOR
  localparam int unsigned FILTERS = 3;
  localparam int unsigned FILTER_TAPS = 3;
  localparam int unsigned BOUNDARIES = 5;
  localparam int unsigned HYPS = 16;
  localparam int unsigned DET_COEF_W = 10;  // Q3.7
  localparam int unsigned DET_COEF_FRAC = 7;
  localparam int unsigned DET_THR_W = 12;
  localparam int unsigned RESP_TAPS = 5;  // g0..g4
  localparam int unsigned RESP_W = 8;
  localparam int unsigned FILT_W = 20;  // filter outputs
  localparam int unsigned DTAB_W = 32;

  // TIMING LOOP
  localparam int unsigned LOOP_PROP_W = NCO_FRAC_W;  // proportional step
  localparam int unsigned LOOP_INT_FRAC = NCO_FRAC_W + 16;  // integrator fraction bits
  localparam int unsigned LOOP_DELTA_W = LOOP_INT_FRAC + 3;  // integrator increment
  localparam int unsigned TED_ERROR_W = EQ_W + RESP_W + 6;  // eight lanes of z times expected z
  localparam int unsigned TED_TAG_W = 8;  // low bits of a word index

  // SECTOR FORMAT
  localparam int unsigned SYNC_W = 24;
  localparam logic [SYNC_W-1:0] SYNC_MARK = 24'h94882A;  // NRZI, first bit is the MSB
  localparam int unsigned SYNC_MAX_ERR = 2;
  localparam int unsigned SYNC_DIST_W = $clog2(SYNC_MAX_ERR + 2);  // up to SYNC_MAX_ERR + 1
  localparam int unsigned FIELD_BITS = 44_075;
  localparam int unsigned EDC_BLOCKS = 215;
  localparam int unsigned EDC_BLOCK_BITS = 205;
  localparam int unsigned EDC_BLOCK_WORDS = 40;
  localparam int unsigned CW_W = 5;
  localparam int unsigned EDC_SYN_W = 3;
  localparam logic [EDC_SYN_W:0] EDC_POLY = 4'b1011;  // x^3 + x + 1 over block bits 0 to 199
  localparam logic [CW_W*EDC_SYN_W-1:0] EDC_TAIL = 15'o63146;  // parity word bits 200 to 204
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned SYM_W = 10;
  localparam int unsigned DATA_SYMS = 3_280;
  localparam int unsigned CHECK_SYMS = 160;
  localparam int unsigned SECTOR_SYMS = 3_440;
  localparam int unsigned SYM_IDX_W = 12;
  localparam int unsigned BLOCK_SYMS = 16;
  localparam int unsigned INTERLEAVES = 4;
  localparam int unsigned RS_N = 860;
  localparam int unsigned RS_K = 820;
  localparam int unsigned RS_PARITY = 40;
  localparam int unsigned RS_POS_W = 10;
  localparam logic [SYM_W:0] GF_POLY = 11'h409;  // x^10 + x^3 + 1
  localparam int unsigned RS_FIRST_ROOT = 1;
  localparam int unsigned USER_BITS = 32_768;
  localparam int unsigned PAD_BITS = 32;
  localparam logic [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;
  localparam int unsigned ERASE_MAX = 40;
  localparam int unsigned ERASE_CNT_W = 6;

  // BUFFER AND OUTPUT
  localparam int unsigned SLOTS = 2;
  localparam int unsigned SLOT_WORDS = 256;
  localparam int unsigned SLOT_ADDR_W = 8;
  localparam int unsigned SLOT_DATA_W = 128;
  localparam int unsigned AXIS_W = 64;
  localparam int unsigned SECTOR_BEATS = 512;
  localparam int unsigned LATENCY_L = 1_344;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned STS_COUNT_W = 8;

  // REGISTER PORT AND ZONE TABLE
  localparam int unsigned APB_ADDR_W = 14;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned ZONE_WORDS = 4;
  localparam int unsigned ZONE_WORD_W = 256;
  localparam int unsigned ZONE_RAM_DEPTH = ZONES * ZONE_WORDS;
  localparam int unsigned ZONE_RAM_ADDR_W = 6;
  localparam int unsigned SNAP_W = ZONE_WORDS * ZONE_WORD_W;
  localparam int unsigned SNAP_LAT = 16;  // request to snapshot ready
  localparam int unsigned ZONE_CLEAR_CYCLES = ZONE_RAM_DEPTH;
  localparam int unsigned APB_DONE_MAX = 350;  // first access cycle to pready, at most

  // ZONE SNAPSHOT FIELDS (bit offsets into the 1,024-bit snapshot)
  // word 0: timing and equalizer
  localparam int unsigned F_OMEGA = 0;
  localparam int unsigned F_START_PHASE = 26;
  localparam int unsigned F_KP_ACQ = 50;
  localparam int unsigned F_KI_ACQ = 55;
  localparam int unsigned F_KP_TRK = 60;
  localparam int unsigned F_KI_TRK = 65;
  localparam int unsigned LOOP_SHIFT_W = 5;
  localparam int unsigned F_EQ_TAP = 70;  // tap t at F_EQ_TAP + EQ_COEF_W * t
  localparam int unsigned F_EQ_GAIN = 170;
  localparam int unsigned F_EQ_DC = 180;
  localparam int unsigned F_SLICE_THR = 188;
  localparam int unsigned F_LMS_SHIFT = 196;
  localparam int unsigned F_GAIN_SHIFT = 200;
  localparam int unsigned F_DC_SHIFT = 204;
  localparam int unsigned ADAPT_SHIFT_W = 4;
  localparam int unsigned F_TRACK_DELAY = 208;
  localparam int unsigned TRACK_DELAY_W = 8;
  // word 1: detector boundaries and response
  localparam int unsigned F_DET_Q = 256;  // q[m][j] at F_DET_Q + DET_COEF_W * (3m + j)
  localparam int unsigned F_DET_THR = 346;  // thr[c][b] at F_DET_THR + DET_THR_W * (5c + b)
  localparam int unsigned F_RESP = 466;  // g[i] at F_RESP + RESP_W * i
  // word 2: decision tables and reliability scaling
  localparam int unsigned F_DTAB = 512;  // case c at F_DTAB + 32c
  localparam int unsigned F_REL_SCALE = 576;  // boundary b at F_REL_SCALE + 8b
  localparam int unsigned REL_SCALE_W = 8;
  localparam int unsigned F_REL_SHIFT = 616;
  localparam int unsigned REL_SHIFT_W = 4;

  // boundary to filter map
  function automatic int unsigned boundary_filter(input int unsigned boundary);
    int unsigned filter;
    case (boundary)
      0, 1: filter = 0;
      2, 3: filter = 1;
      default: filter = 2;
    endcase
    return filter;
  endfunction

  // SYNC STATES (readable in STATUS)
  typedef enum logic [2:0] {
    SYNC_IDLE = 3'd0,
    SYNC_ACQUIRE = 3'd1,
    SYNC_SEARCH = 3'd2,
    SYNC_DATA = 3'd3,
    SYNC_WAIT_GATE_LOW = 3'd4
  } sync_state_e;

  // EQUALIZER LOOPS
  localparam int unsigned EQ_ADAPT_LAG = 20;  // words from an error's word to its use
  localparam int unsigned EQ_RESULT_DEPTH = 16;  // loop results waiting for their word
  localparam int unsigned EQ_WORD_SLOTS = 16;  // words waiting for their decisions
  localparam int unsigned EQ_SIGN_SUM_W = $clog2(LANES) + 2;  // sum of eight signs
  localparam int unsigned EQ_LEVEL_SUM_W = RESP_W + 7;  // sum of eight level errors

  // SYNC AND FRAMING
  localparam int unsigned SYNC_QUAL_W = 8;  // SYNC_QUAL.len
  localparam int unsigned SYNC_LIMIT_W = 16;  // SYNC_ACQ_LIMIT and SYNC_WINDOW

  // TIMING RECOVERY
  localparam int unsigned PATTERN_PHASE_W = 2;  // bit within the four-bit 2T period
  localparam logic [OMEGA_W-1:0] LOOP_STEP_MAX = OMEGA_W'(19_173_961);  // largest Q2.24 below 8/7
  localparam int unsigned TRACK_QUEUE_DEPTH = 16;  // tracking errors waiting for their word
  localparam int unsigned TRACK_HOLD = 64;  // word residual from which a tracking error is held
  localparam int unsigned TRACK_HOLD_SHIFT = 2;  // extra shift of a held error's P
  // The integrator window is omega plus or minus 1/2^LOOP_WINDOW_SHIFT of it,
  // which stays below 2^(LOOP_OFFSET_W - 2) at integrator scale because omega
  // is below 2. The two extra bits hold the sign and the sum of an offset and
  // a cut increment.
  localparam int unsigned LOOP_WINDOW_SHIFT = 8;
  localparam int unsigned LOOP_OFFSET_W =
      OMEGA_W + LOOP_INT_FRAC - NCO_FRAC_W - LOOP_WINDOW_SHIFT + 2;

endpackage
