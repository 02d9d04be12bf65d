// APB4 register file with the global registers, events and counters.
module tcr_regs_apb
  import tcr_pkg::*;
#(
    localparam int unsigned PART_W = $clog2(ZONE_WORD_W / APB_DATA_W)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // APB4
    input  logic             [     APB_ADDR_W-1:0] paddr,
    input  logic                                   psel,
    input  logic                                   penable,
    input  logic                                   pwrite,
    input  logic             [     APB_DATA_W-1:0] pwdata,
    input  logic             [   APB_DATA_W/8-1:0] pstrb,
    output logic             [     APB_DATA_W-1:0] prdata,
    output logic                                   pready,
    output logic                                   pslverr,
    // zone table
    output logic                                   zone_req,
    output logic                                   zone_write,
    output logic                                   zone_bank_active,
    output logic             [ZONE_RAM_ADDR_W-1:0] zone_addr,
    output logic             [         PART_W-1:0] zone_part,
    input  logic                                   zone_done,
    input  logic             [     APB_DATA_W-1:0] zone_rdata,
    input  logic                                   init_done,
    input  logic             [          ZONES-1:0] pending,
    output logic             [          ZONES-1:0] commit_set,
    output logic             [          ZONES-1:0] zone_valid,
    input  logic                                   zone_error,
    // units
           tcr_cfg_if.regs                         cfg,
           tcr_evt_if.regs                         evt,
           tcr_adapt_if.regs                       adapt
);

  // ADDRESS MAP
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 14'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 14'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_EVT_STICKY = 14'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_ZONE_VALID = 14'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_ZONE_COMMIT = 14'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYNC_QUAL = 14'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYNC_ACQ_LIMIT = 14'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYNC_WINDOW = 14'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERASE_CFG = 14'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOOP_CFG = 14'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_TAP_CTRL = 14'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_SYNC_POS = 14'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOOP_FREQ = 14'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_EQ_GAIN = 14'h048;
  localparam logic [APB_ADDR_W-1:0] ADDR_EQ_DC = 14'h04C;
  localparam logic [APB_ADDR_W-1:0] ADDR_EQ_TAP = 14'h050;  // tap t at 0x050 + 4t
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_CORRECTED = 14'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_ERASURES = 14'h084;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_FAILED = 14'h088;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_DELIVERED = 14'h08C;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_TIMEOUT = 14'h090;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_OVERRUN = 14'h094;
  localparam logic [APB_ADDR_W-1:0] ADDR_CNT_ABORT = 14'h098;
  localparam int unsigned WINDOW_W = 2;
  localparam logic [WINDOW_W-1:0] WINDOW_ZONE = 2'b01;  // 0x1000 to 0x1FFF

  // FIELDS AND RESET VALUES
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h5443_5244;
  localparam int unsigned EVENTS = 6;
  localparam int unsigned ERASE_W = 14;
  localparam int unsigned LOOP_W = 4;
  localparam logic [SYNC_QUAL_W-1:0] SYNC_QUAL_RESET = 8'h30;
  localparam logic [SYNC_LIMIT_W-1:0] SYNC_ACQ_LIMIT_RESET = 16'h0800;
  localparam logic [SYNC_LIMIT_W-1:0] SYNC_WINDOW_RESET = 16'h0200;
  localparam logic [ERASE_W-1:0] ERASE_CFG_RESET = 14'h2826;
  localparam int unsigned ERASE_THR_EDC = 0;
  localparam int unsigned ERASE_THR_LOW = 4;
  localparam int unsigned ERASE_CAP = 8;
  localparam int unsigned FREEZE_TIMING = 0;
  localparam int unsigned FREEZE_GAIN = 1;
  localparam int unsigned FREEZE_DC = 2;
  localparam int unsigned FREEZE_LMS = 3;

  // COUNTER INDICES
  localparam int unsigned COUNTERS = 7;
  localparam int unsigned CNT_CORRECTED = 0;
  localparam int unsigned CNT_ERASURES = 1;
  localparam int unsigned CNT_FAILED = 2;
  localparam int unsigned CNT_DELIVERED = 3;
  localparam int unsigned CNT_TIMEOUT = 4;
  localparam int unsigned CNT_OVERRUN = 5;
  localparam int unsigned CNT_ABORT = 6;

  // GLOBAL REGISTER SELECTS
  localparam int unsigned G_ID = 0;
  localparam int unsigned G_STATUS = 1;
  localparam int unsigned G_EVT_STICKY = 2;
  localparam int unsigned G_ZONE_VALID = 3;
  localparam int unsigned G_ZONE_COMMIT = 4;
  localparam int unsigned G_SYNC_QUAL = 5;
  localparam int unsigned G_SYNC_ACQ_LIMIT = 6;
  localparam int unsigned G_SYNC_WINDOW = 7;
  localparam int unsigned G_ERASE_CFG = 8;
  localparam int unsigned G_LOOP_CFG = 9;
  localparam int unsigned G_SYNC_POS = 10;
  localparam int unsigned G_LOOP_FREQ = 11;
  localparam int unsigned G_EQ_GAIN = 12;
  localparam int unsigned G_EQ_DC = 13;
  localparam int unsigned G_COUNT = 14;  // counter i at G_COUNT + i
  localparam int unsigned G_EQ_TAP = G_COUNT + COUNTERS;  // tap t at G_EQ_TAP + t
  localparam int unsigned G_TAP_CTRL = G_EQ_TAP + EQ_TAPS;
  localparam int unsigned GLOBALS = G_TAP_CTRL + 1;

  function automatic logic [APB_ADDR_W-1:0] global_address(input int unsigned index);
    logic [APB_ADDR_W-1:0] address;
    case (index)
      G_ID: address = ADDR_ID;
      G_STATUS: address = ADDR_STATUS;
      G_EVT_STICKY: address = ADDR_EVT_STICKY;
      G_ZONE_VALID: address = ADDR_ZONE_VALID;
      G_ZONE_COMMIT: address = ADDR_ZONE_COMMIT;
      G_SYNC_QUAL: address = ADDR_SYNC_QUAL;
      G_SYNC_ACQ_LIMIT: address = ADDR_SYNC_ACQ_LIMIT;
      G_SYNC_WINDOW: address = ADDR_SYNC_WINDOW;
      G_ERASE_CFG: address = ADDR_ERASE_CFG;
      G_LOOP_CFG: address = ADDR_LOOP_CFG;
      G_SYNC_POS: address = ADDR_SYNC_POS;
      G_LOOP_FREQ: address = ADDR_LOOP_FREQ;
      G_EQ_GAIN: address = ADDR_EQ_GAIN;
      G_EQ_DC: address = ADDR_EQ_DC;
      G_COUNT + CNT_CORRECTED: address = ADDR_CNT_CORRECTED;
      G_COUNT + CNT_ERASURES: address = ADDR_CNT_ERASURES;
      G_COUNT + CNT_FAILED: address = ADDR_CNT_FAILED;
      G_COUNT + CNT_DELIVERED: address = ADDR_CNT_DELIVERED;
      G_COUNT + CNT_TIMEOUT: address = ADDR_CNT_TIMEOUT;
      G_COUNT + CNT_OVERRUN: address = ADDR_CNT_OVERRUN;
      G_COUNT + CNT_ABORT: address = ADDR_CNT_ABORT;
      G_TAP_CTRL: address = ADDR_TAP_CTRL;
      default: address = ADDR_EQ_TAP + APB_ADDR_W'(APB_DATA_W / 8 * (index - G_EQ_TAP));
    endcase
    return address;
  endfunction

  typedef struct packed {
    logic [WINDOW_W-1:0]             window;
    logic                            bank_active;
    logic [ZONE_RAM_ADDR_W-1:0]      word;         // 4z + w
    logic [PART_W-1:0]               part;
    logic [$clog2(APB_DATA_W/8)-1:0] byte_offset;
  } window_addr_t;

  window_addr_t                    window_addr;
  logic                            access;
  logic         [     GLOBALS-1:0] select;
  logic         [     GLOBALS-1:0] select_q;
  logic                            global_hit_q;
  logic                            window_hit;
  logic                            window_hit_q;
  logic         [      ZONE_W-1:0] window_zone;
  logic                            refused;
  logic                            slave_error;
  logic                            write_done;
  logic         [  APB_DATA_W-1:0] global_value     [ GLOBALS];
  logic         [  APB_DATA_W-1:0] global_rdata;
  // Bits above each RW register's fields are reserved and are dropped on a write.
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [  APB_DATA_W-1:0] write_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  logic         [      EVENTS-1:0] event_pulse;
  logic         [      EVENTS-1:0] sticky_q;
  logic         [       ZONES-1:0] zone_valid_q;
  logic         [ SYNC_QUAL_W-1:0] sync_qual_q;
  logic         [SYNC_LIMIT_W-1:0] sync_acq_limit_q;
  logic         [SYNC_LIMIT_W-1:0] sync_window_q;
  logic         [     ERASE_W-1:0] erase_cfg_q;
  logic         [      LOOP_W-1:0] loop_cfg_q;
  logic                            tap_enable_q;
  logic         [   BIT_IDX_W-1:0] sync_pos_q;

  logic         [    COUNTERS-1:0] count_clear;
  logic         [    COUNTERS-1:0] count_event;
  logic         [ STS_COUNT_W-1:0] count_amount     [COUNTERS];
  logic         [  APB_DATA_W-1:0] count            [COUNTERS];

  // DECODE
  // The address is decoded in every cycle and registered. APB holds paddr from the setup phase
  // to the end of the access, so each access phase uses its own address's decode with no wait
  // state, and the decode stays off the paths to the counters and registers. An access held
  // through a reset finds the decode cleared in the first cycle after it, which is harmless
  // because pready waits for the post-reset clear.
  assign access = psel & penable;
  assign window_addr = paddr;
  assign window_hit = window_addr.window == WINDOW_ZONE && window_addr.byte_offset == '0;

  always_comb begin
    for (int unsigned index = 0; index < GLOBALS; index++) begin
      select[index] = paddr == global_address(index);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_q     <= '0;
      global_hit_q <= 1'b0;
      window_hit_q <= 1'b0;
    end else begin
      select_q     <= select;
      global_hit_q <= |select;
      window_hit_q <= window_hit;
    end
  end

  assign window_zone = window_addr.word[ZONE_RAM_ADDR_W-1-:ZONE_W];
  assign refused = window_hit_q & pwrite & (window_addr.bank_active | pending[window_zone]);
  assign slave_error = (~global_hit_q & ~window_hit_q) | refused;

  // Every access waits for the post-reset clear. Global registers and refused accesses then
  // complete at once, zone words when the table has served them.
  assign pready = rst_n & init_done & access & (global_hit_q | slave_error | zone_done);
  assign pslverr = pready & slave_error;
  assign prdata = window_hit_q ? zone_rdata : global_rdata;
  assign write_done = pready & pwrite & global_hit_q;

  assign zone_req = access & init_done & window_hit_q & ~refused;
  assign zone_write = pwrite;
  assign zone_bank_active = window_addr.bank_active;
  assign zone_addr = window_addr.word;
  assign zone_part = window_addr.part;

  // READ MUX
  always_comb begin
    global_value                   = '{default: '0};
    global_value[G_ID]             = ID_VALUE;
    global_value[G_STATUS]         = APB_DATA_W'({evt.sync_state, init_done});
    global_value[G_EVT_STICKY]     = APB_DATA_W'(sticky_q);
    global_value[G_ZONE_VALID]     = APB_DATA_W'(zone_valid_q);
    global_value[G_ZONE_COMMIT]    = APB_DATA_W'(pending);
    global_value[G_SYNC_QUAL]      = APB_DATA_W'(sync_qual_q);
    global_value[G_SYNC_ACQ_LIMIT] = APB_DATA_W'(sync_acq_limit_q);
    global_value[G_SYNC_WINDOW]    = APB_DATA_W'(sync_window_q);
    global_value[G_ERASE_CFG]      = APB_DATA_W'(erase_cfg_q);
    global_value[G_LOOP_CFG]       = APB_DATA_W'(loop_cfg_q);
    global_value[G_SYNC_POS]       = APB_DATA_W'(sync_pos_q);
    global_value[G_LOOP_FREQ]      = APB_DATA_W'(adapt.freq);
    global_value[G_EQ_GAIN]        = APB_DATA_W'(adapt.gain);
    global_value[G_EQ_DC]          = APB_DATA_W'(adapt.dc);
    global_value[G_TAP_CTRL]       = APB_DATA_W'(tap_enable_q);
    for (int i = 0; i < COUNTERS; i++) begin
      global_value[G_COUNT+i] = count[i];
    end
    for (int t = 0; t < EQ_TAPS; t++) begin
      global_value[G_EQ_TAP+t] = APB_DATA_W'(adapt.tap[t]);
    end

    global_rdata = '0;
    for (int unsigned index = 0; index < GLOBALS; index++) begin
      if (select_q[index]) begin
        global_rdata = global_rdata | global_value[index];
      end
    end
  end

  // BYTE STROBE MERGE
  always_comb begin
    write_merged = global_rdata;
    for (int unsigned lane = 0; lane < APB_DATA_W / 8; lane++) begin
      if (pstrb[lane]) begin
        write_merged[lane*8+:8] = pwdata[lane*8+:8];
      end
    end
  end

  // CONFIGURATION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zone_valid_q     <= '0;
      sync_qual_q      <= SYNC_QUAL_RESET;
      sync_acq_limit_q <= SYNC_ACQ_LIMIT_RESET;
      sync_window_q    <= SYNC_WINDOW_RESET;
      erase_cfg_q      <= ERASE_CFG_RESET;
      loop_cfg_q       <= '0;
      tap_enable_q     <= 1'b0;
    end else if (write_done) begin
      if (select_q[G_ZONE_VALID]) begin
        zone_valid_q <= write_merged[ZONES-1:0];
      end
      if (select_q[G_SYNC_QUAL]) begin
        sync_qual_q <= write_merged[SYNC_QUAL_W-1:0];
      end
      if (select_q[G_SYNC_ACQ_LIMIT]) begin
        sync_acq_limit_q <= write_merged[SYNC_LIMIT_W-1:0];
      end
      if (select_q[G_SYNC_WINDOW]) begin
        sync_window_q <= write_merged[SYNC_LIMIT_W-1:0];
      end
      if (select_q[G_ERASE_CFG]) begin
        erase_cfg_q <= write_merged[ERASE_W-1:0];
      end
      if (select_q[G_LOOP_CFG]) begin
        loop_cfg_q <= write_merged[LOOP_W-1:0];
      end
      if (select_q[G_TAP_CTRL]) begin
        tap_enable_q <= write_merged[0];
      end
    end
  end

  assign zone_valid = zone_valid_q;
  assign cfg.qual_len = sync_qual_q;
  assign cfg.acq_limit = sync_acq_limit_q;
  assign cfg.search_window = sync_window_q;
  assign cfg.erase_thr_edc = erase_cfg_q[ERASE_THR_EDC+:REL_W];
  assign cfg.erase_thr_low = erase_cfg_q[ERASE_THR_LOW+:REL_W];
  assign cfg.erase_cap = erase_cfg_q[ERASE_CAP+:ERASE_CNT_W];
  assign cfg.freeze_timing = loop_cfg_q[FREEZE_TIMING];
  assign cfg.freeze_gain = loop_cfg_q[FREEZE_GAIN];
  assign cfg.freeze_dc = loop_cfg_q[FREEZE_DC];
  assign cfg.freeze_lms = loop_cfg_q[FREEZE_LMS];
  assign cfg.tap_enable = tap_enable_q;

  // COMMIT
  // W1S acts on the full write, whatever the strobes.
  assign commit_set = (write_done && select_q[G_ZONE_COMMIT]) ? pwdata[ZONES-1:0] : '0;

  // STICKY EVENTS
  assign event_pulse = {
    zone_error, evt.overrun, evt.abort, evt.sector_end, evt.sync_timeout, evt.sync_found
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_q <= '0;
    end else if (write_done && select_q[G_EVT_STICKY]) begin
      sticky_q <= (sticky_q & ~pwdata[EVENTS-1:0]) | event_pulse;
    end else begin
      sticky_q <= sticky_q | event_pulse;
    end
  end

  // SYNC POSITION
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_pos_q <= '0;
    end else if (evt.sync_found) begin
      sync_pos_q <= evt.sync_pos;
    end
  end

  // COUNTERS
  assign count_event[CNT_CORRECTED]  = evt.delivered;
  assign count_event[CNT_ERASURES]   = evt.delivered;
  assign count_event[CNT_FAILED]     = evt.failed;
  assign count_event[CNT_DELIVERED]  = evt.delivered;
  assign count_event[CNT_TIMEOUT]    = evt.sync_timeout;
  assign count_event[CNT_OVERRUN]    = evt.overrun;
  assign count_event[CNT_ABORT]      = evt.abort;

  assign count_amount[CNT_CORRECTED] = evt.corrected;
  assign count_amount[CNT_ERASURES]  = evt.erasures;
  assign count_amount[CNT_FAILED]    = STS_COUNT_W'(1);
  assign count_amount[CNT_DELIVERED] = STS_COUNT_W'(1);
  assign count_amount[CNT_TIMEOUT]   = STS_COUNT_W'(1);
  assign count_amount[CNT_OVERRUN]   = STS_COUNT_W'(1);
  assign count_amount[CNT_ABORT]     = STS_COUNT_W'(1);

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
    // Any write clears, whatever the data and strobes.
    assign count_clear[index] = write_done && select_q[G_COUNT+index];

    tcr_regs_counter #(
        .COUNT_W (APB_DATA_W),
        .AMOUNT_W(STS_COUNT_W)
    ) u_counter (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (count_clear[index]),
        .event_in(count_event[index]),
        .amount  (count_amount[index]),
        .count   (count[index])
    );
  end

endmodule
