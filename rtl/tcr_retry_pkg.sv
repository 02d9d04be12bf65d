// Widths, constants, register map and reset values of the retry decoder.
package tcr_retry_pkg;
  import tcr_pkg::*;

  // RANKING
  localparam int unsigned RANK_KEY_W = REL_W + 1;  // {~cand, score}
  localparam int unsigned RANK_LEN = 40;
  localparam int unsigned RANK_IDX_W = $clog2(RANK_LEN + 1);
  localparam int unsigned RANK_LATENCY = 2;  // symbol at rank input to its place in the list
  localparam int unsigned CAND_CNT_W = 6;  // candidates per interleave, capped at 40
  localparam int unsigned CAP_W = 6;
  localparam int unsigned CAP_MAX = 40;
  localparam int unsigned INTERLEAVE_W = $clog2(INTERLEAVES);
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);

  // TRIAL TABLE
  localparam int unsigned TABLE_ENTRIES = 8;
  localparam int unsigned TABLE_COUNT_W = 4;
  localparam int unsigned TRIAL_K_W = 6;
  localparam logic [TRIAL_K_W-1:0] TRIAL_K_CAND = 6'd63;
  localparam int unsigned MARGIN_W = 4;
  localparam int unsigned MARGIN_MIN = 2;
  localparam int unsigned WINDOW_W = 2;
  localparam int unsigned SUSPECT_MAX = 40;
  localparam int unsigned CORR_MAX = RS_PARITY;  // corrections of one interleave

  typedef struct packed {
    logic                                    enable;
    logic [MARGIN_W-1:0]                     margin;
    logic [WINDOW_W-1:0]                     window;
    logic [TABLE_COUNT_W-1:0]                count;
    logic [TABLE_ENTRIES-1:0][TRIAL_K_W-1:0] k;
    logic [TABLE_ENTRIES-1:0]                suspect;
  } retry_cfg_t;

  // STATUS
  localparam int unsigned STS_K_W = 8;
  localparam int unsigned STS_ITER_W = 4;
  localparam int unsigned STS_TRIALS_W = 8;

  typedef struct packed {
    logic                    fail;
    logic                    recovered;   // a table trial was accepted, no fail
    logic [STS_COUNT_W-1:0]  corrected;
    logic [STS_K_W-1:0]      k_total;
    logic [STS_ITER_W-1:0]   iterations;
    logic [STS_TRIALS_W-1:0] trials;
  } retry_status_t;

  // DECODE TIME BOUNDS
  localparam int unsigned DECODE_START_MAX = 16;
  localparam int unsigned TRIAL_CYCLES_MAX = 320;
  localparam int unsigned SUSPECT_CYCLES_MAX = 320;
  localparam int unsigned WRITE_CYCLES_MAX = 700;
  localparam int unsigned CRC_CYCLES_MAX = 300;

  // REGISTER MAP
  localparam int unsigned RETRY_APB_ADDR_W = 8;
  localparam logic [31:0] RETRY_ID = 32'h5443_5252;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_ID = 8'h00;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_CTRL = 8'h04;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_STATUS = 8'h08;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_EVT_STICKY = 8'h0C;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_RETRY_CFG = 8'h10;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_TRIAL_COUNT = 8'h14;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_TRIAL = 8'h20;  // entry i at 0x20 + 4i
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_CNT_CAPTURED = 8'h40;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_CNT_DELIVERED = 8'h44;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_CNT_FAILED = 8'h48;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_CNT_RECOVERED = 8'h4C;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_CNT_DROPPED = 8'h50;
  localparam logic [RETRY_APB_ADDR_W-1:0] RA_CNT_TRIALS = 8'h54;
  localparam int unsigned TRIAL_SUSPECT_BIT = 8;
  localparam int unsigned CFG_WINDOW_LSB = 8;

  // RESET VALUES
  // The default table is chosen with the reference model.
  localparam logic [MARGIN_W-1:0] MARGIN_DEFAULT = 4'd2;
  localparam logic [WINDOW_W-1:0] WINDOW_DEFAULT = 2'd1;
  localparam logic [TABLE_COUNT_W-1:0] COUNT_DEFAULT = 4'd8;
  localparam logic [TABLE_ENTRIES-1:0][TRIAL_K_W-1:0] K_DEFAULT = {
    6'd8, 6'd20, 6'd36, 6'd0, 6'd8, 6'd16, 6'd24, 6'd32
  };
  localparam logic [TABLE_ENTRIES-1:0] SUSPECT_DEFAULT = 8'b1110_0000;

endpackage
