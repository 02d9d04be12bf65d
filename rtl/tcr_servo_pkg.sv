// Widths, constants, register map and reset values of the servo demodulator.
package tcr_servo_pkg;
  import tcr_pkg::*;

  // TIMEBASE AND PHASE
  localparam int unsigned TB_W = 40;  // sample time
  localparam int unsigned FREQ_W = 24;  // cells per sample, 24 fraction bits
  localparam logic [FREQ_W-1:0] FREQ_MIN = 24'h10_0000;  // 16 samples per cell
  localparam logic [FREQ_W-1:0] FREQ_MAX = 24'h40_0000;  // 4 samples per cell
  localparam int unsigned PHASE_FRAC_W = 24;
  localparam int unsigned CELL_PHASE_W = 36;  // cells modulo 4,096, 24 fraction bits
  localparam int unsigned DELTA_W = 26;  // grid offset modulo 4 cells
  localparam int unsigned SINE_ADDR_W = 6;
  localparam int unsigned SINE_W = 8;
  localparam int unsigned PRODUCT_W = ADC_W + SINE_W;
  localparam int unsigned BLOCK_CELLS = 16;
  localparam int unsigned BLOCK_SUM_W = 23;
  localparam int unsigned BURST_SUM_W = 27;
  localparam int unsigned BIT_SUM_W = 11;
  localparam int unsigned REL_MAX = 255;
  localparam int unsigned SRV_REL_W = 8;

  // CORDIC
  localparam int unsigned VEC_W = 20;  // CORDIC input
  localparam int unsigned CORDIC_W = 22;
  localparam int unsigned ANGLE_W = 16;
  localparam int unsigned CORDIC_ITER = 16;
  localparam int unsigned BLOCK_VEC_SHIFT = 4;
  localparam int unsigned BURST_VEC_SHIFT = 6;
  localparam int unsigned MAG_SHIFT = 5;
  localparam logic [2:0] TAG_BLOCK = 3'd4;  // tags 0 to 3 are bursts A to D

  // FIELD
  localparam int unsigned SAM_BITS = 16;
  localparam int unsigned GRAY_BITS = 31;
  localparam int unsigned TRACK_W = 20;
  localparam int unsigned WEDGE_W = 10;
  localparam int unsigned GRAY_END_CELLS = 63;  // wedge phase at the Gray field's end
  localparam int unsigned BURSTS = 4;
  localparam int unsigned BURST_MIN = 8;
  localparam int unsigned BURST_EDGE_CELLS = 2;

  // PES
  localparam int unsigned AMP_W = 16;
  localparam int unsigned DIFF_W = AMP_W + 1;
  localparam int unsigned PES_W = 16;
  localparam int unsigned PES_FRAC_W = 14;

  // PERIOD AND PREDICTION
  localparam int unsigned PERIOD_W = 28;  // samples, 8 fraction bits
  localparam int unsigned PERIOD_FRAC_W = 8;
  localparam int unsigned PRED_W = TB_W + PERIOD_FRAC_W;
  localparam int unsigned MISS_W = 4;
  localparam int unsigned SEARCH_UNIT_W = 6;  // SEARCH_LIMIT counts 64 clocks
  localparam int unsigned CLOSE_MARGIN = 16;  // samples after the SAM window

  // PORT TIMING
  localparam int unsigned GRID_LATENCY = 24;
  localparam int unsigned SAM_LATENCY = 8;
  localparam int unsigned RESULT_LATENCY = 48;
  localparam int unsigned RESTART_LOW = 4;

  // INTERNAL TIMING
  // Fixed by the units that meet at each point, so the port timing holds.
  localparam int unsigned BLOCK_LAT = 6;  // block end clock to block_done
  localparam int unsigned SAM_DET_LAT = 5;  // window end clock to sam_found, search_end
  localparam int unsigned BURST_LAT = 6;  // burst window end clock to its CORDIC input
  localparam int unsigned CORDIC_LAT = 17;  // input to output

  // MODES
  typedef enum logic [1:0] {
    MODE_IDLE   = 2'd0,
    MODE_SEARCH = 2'd1,
    MODE_TRACK  = 2'd2
  } servo_mode_e;

  // REGISTER FIELDS
  localparam int unsigned PAD_W = 8;
  localparam int unsigned BURST_W = 8;
  localparam int unsigned GAP_W = 8;
  localparam int unsigned QUAL_THR_W = 16;
  localparam int unsigned QUAL_COUNT_W = 4;
  localparam int unsigned SAM_ERRORS_W = 2;
  localparam int unsigned SAM_SEARCH_W = 8;
  localparam int unsigned SAM_TOL_W = 12;
  localparam int unsigned MISS_LIMIT_W = 4;
  localparam int unsigned SEARCH_LIMIT_W = 16;
  localparam int unsigned GATE_LEAD_W = 20;

  typedef struct packed {
    logic [FREQ_W-1:0]         freq;
    logic [PERIOD_W-1:0]       period;
    logic [ZONE_W-1:0]         zone;
    logic [PAD_W-1:0]          pad;
    logic [BURST_W-1:0]        burst;
    logic [GAP_W-1:0]          gap;
    logic [SAM_BITS-1:0]       sam_pattern;
    logic [WEDGE_W-1:0]        wedge_count;
    logic [QUAL_THR_W-1:0]     qual_thr;
    logic [QUAL_COUNT_W-1:0]   qual_count;
    logic [SAM_ERRORS_W-1:0]   sam_errors;
    logic [SAM_SEARCH_W-1:0]   sam_search;
    logic [SAM_TOL_W-1:0]      sam_tol;
    logic [MISS_LIMIT_W-1:0]   miss_limit;
    logic [SEARCH_LIMIT_W-1:0] search_limit;
    logic [GATE_LEAD_W-1:0]    gate_lead;
  } servo_cfg_t;

  // RESULT
  typedef struct packed {
    logic                 found;
    logic                 coasted;
    logic                 lost;
    logic                 zone_change;
    logic                 restart;
    logic                 parity_err;
    logic                 wedge_mismatch;
    logic                 zero_den;
    logic [1:0]           mode;
    logic [ZONE_W-1:0]    zone;
    logic [TRACK_W-1:0]   track;
    logic [WEDGE_W-1:0]   wedge;
    logic [SRV_REL_W-1:0] rel_min;
    logic [AMP_W-1:0]     a;
    logic [AMP_W-1:0]     b;
    logic [AMP_W-1:0]     c;
    logic [AMP_W-1:0]     d;
    logic [DIFF_W-1:0]    n;
    logic [DIFF_W-1:0]    q;
    logic [PES_W-1:0]     pes_n;
    logic [PES_W-1:0]     pes_q;
    logic [31:0]          anchor;
    logic [31:0]          interval;
  } servo_result_t;

  // Wedge fields the sequencer hands to result assembly
  typedef struct packed {
    logic                 found;
    logic                 coasted;
    logic                 lost;
    logic                 zone_change;
    logic                 restart;
    logic                 parity_err;
    logic                 wedge_mismatch;
    logic [1:0]           mode;
    logic [ZONE_W-1:0]    zone;
    logic [TRACK_W-1:0]   track;
    logic [WEDGE_W-1:0]   wedge;
    logic [SRV_REL_W-1:0] rel_min;
    logic [31:0]          anchor;
    logic [31:0]          interval;
  } servo_wedge_t;

  // EVENTS
  localparam int unsigned EVENTS = 7;
  localparam int unsigned EV_SAM_FOUND = 0;
  localparam int unsigned EV_RESULT = 1;
  localparam int unsigned EV_MISS = 2;
  localparam int unsigned EV_LOST = 3;
  localparam int unsigned EV_SEARCH_TIMEOUT = 4;
  localparam int unsigned EV_LATE_GATE = 5;
  localparam int unsigned EV_ZONE_CHANGE = 6;

  // REGISTER MAP
  localparam int unsigned SERVO_APB_ADDR_W = 10;
  localparam logic [31:0] SERVO_ID = 32'h5443_5356;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_ID = 10'h000;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_CTRL = 10'h004;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_STATUS = 10'h008;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_PERIOD_EST = 10'h00C;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_FORMAT = 10'h010;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_SAM = 10'h014;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_QUAL = 10'h018;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_WINDOW = 10'h01C;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_GATE_LEAD = 10'h020;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_EVENTS = 10'h024;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_TB_LO = 10'h028;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_TB_HI = 10'h02C;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_CNT_WEDGES = 10'h030;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_CNT_SAMS = 10'h034;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_CNT_MISSES = 10'h038;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_CNT_PARITY = 10'h03C;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_CNT_LOST = 10'h040;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_RESULT0 = 10'h080;
  localparam int unsigned RESULT_WORDS = 9;
  localparam logic [SERVO_APB_ADDR_W-1:0] SA_ZONE0 = 10'h100;  // 8 bytes a zone

  // RESET VALUES
  localparam logic [31:0] SR_FORMAT = 32'h0008_2010;
  localparam logic [31:0] SR_SAM = 32'h0100_F1A4;
  localparam logic [31:0] SR_QUAL = 32'h4014_1F40;
  localparam logic [31:0] SR_WINDOW = 32'h0400_3080;
  localparam logic [31:0] SR_GATE_LEAD = 32'h0000_0800;
  localparam logic [31:0] SR_ZONE_FREQ = 32'h0020_0000;
  localparam logic [31:0] SR_ZONE_PERIOD = 32'h007D_0000;
endpackage
