// APB4 registers of the servo demodulator: control, format, zones, events, counters and results.
module tcr_servo_regs
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                 [          ZONE_W-1:0] zone_sel,
    // APB4
    input  logic                 [SERVO_APB_ADDR_W-1:0] paddr,
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic                 [      APB_DATA_W-1:0] pwdata,
    input  logic                 [                 3:0] pstrb,
    input  logic                 [                 2:0] pprot,
    output logic                 [      APB_DATA_W-1:0] prdata,
    output logic                                        pready,
    output logic                                        pslverr,
    // units
           tcr_servo_cfg_if.regs                        cfg,
           tcr_servo_res_if.regs                        res
);

  localparam int unsigned WORD_BYTES = APB_DATA_W / 8;
  localparam int unsigned WORD_SEL_W = $clog2(WORD_BYTES);
  localparam int unsigned ZONE_BYTES = 8;
  localparam int unsigned ZONE_SEL_LSB = $clog2(ZONE_BYTES);
  localparam int unsigned TB_LO_W = APB_DATA_W;
  localparam int unsigned TB_HI_W = TB_W - TB_LO_W;

  // CTRL fields
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_SEARCH = 1;

  // STATUS fields
  localparam int unsigned STATUS_MODE_LSB = 0;
  localparam int unsigned STATUS_GATE = 2;
  localparam int unsigned STATUS_MISSES_LSB = 4;
  localparam int unsigned STATUS_HELD = 8;
  localparam int unsigned STATUS_EXPECTED_LSB = 16;

  // FORMAT, SAM, QUAL, WINDOW and GATE_LEAD fields
  localparam int unsigned PAD_LSB = 0;
  localparam int unsigned BURST_LSB = 8;
  localparam int unsigned GAP_LSB = 16;
  localparam int unsigned SAM_PATTERN_LSB = 0;
  localparam int unsigned WEDGE_COUNT_LSB = 16;
  localparam int unsigned QUAL_THR_LSB = 0;
  localparam int unsigned QUAL_COUNT_LSB = 16;
  localparam int unsigned SAM_ERRORS_LSB = 20;
  localparam int unsigned SAM_SEARCH_LSB = 24;
  localparam int unsigned SAM_TOL_LSB = 0;
  localparam int unsigned MISS_LIMIT_LSB = 12;
  localparam int unsigned SEARCH_LIMIT_LSB = 16;
  localparam int unsigned GATE_LEAD_LSB = 0;

  // RESULT0 fields
  localparam int unsigned R0_FOUND = 0;
  localparam int unsigned R0_COASTED = 1;
  localparam int unsigned R0_LOST = 2;
  localparam int unsigned R0_ZONE_CHANGE = 3;
  localparam int unsigned R0_RESTART = 4;
  localparam int unsigned R0_PARITY_ERR = 5;
  localparam int unsigned R0_WEDGE_MISMATCH = 6;
  localparam int unsigned R0_ZERO_DEN = 7;
  localparam int unsigned R0_MODE_LSB = 8;
  localparam int unsigned R0_ZONE_LSB = 10;
  localparam int unsigned R0_REL_MIN_LSB = 16;

  // RESULT1 to RESULT8 layout
  localparam int unsigned R1_WEDGE_LSB = 20;

  // Result word numbers
  localparam int unsigned RW_FLAGS = 0;
  localparam int unsigned RW_TRACK = 1;
  localparam int unsigned RW_AB = 2;
  localparam int unsigned RW_CD = 3;
  localparam int unsigned RW_N = 4;
  localparam int unsigned RW_Q = 5;
  localparam int unsigned RW_PES = 6;
  localparam int unsigned RW_ANCHOR = 7;
  localparam int unsigned RW_INTERVAL = 8;
  localparam int unsigned RESULT_SEL_W = $clog2(RESULT_WORDS);

  // counter order, one word apart from CNT_WEDGES
  localparam int unsigned COUNTERS = 5;
  localparam int unsigned COUNTER_SEL_W = $clog2(COUNTERS);
  localparam int unsigned C_WEDGES = 0;
  localparam int unsigned C_SAMS = 1;
  localparam int unsigned C_MISSES = 2;
  localparam int unsigned C_PARITY = 3;
  localparam int unsigned C_LOST = 4;

  typedef logic [APB_DATA_W-1:0] word_t;

  function automatic word_t field(int unsigned lsb, int unsigned width);
    return ((word_t'(1) << width) - word_t'(1)) << lsb;
  endfunction

  localparam word_t PAD_FIELD = field(PAD_LSB, PAD_W);
  localparam word_t BURST_FIELD = field(BURST_LSB, BURST_W);
  localparam word_t GAP_FIELD = field(GAP_LSB, GAP_W);
  localparam word_t PATTERN_FIELD = field(SAM_PATTERN_LSB, SAM_BITS);
  localparam word_t WEDGE_COUNT_FIELD = field(WEDGE_COUNT_LSB, WEDGE_W);
  localparam word_t QUAL_THR_FIELD = field(QUAL_THR_LSB, QUAL_THR_W);
  localparam word_t QUAL_COUNT_FIELD = field(QUAL_COUNT_LSB, QUAL_COUNT_W);
  localparam word_t SAM_ERRORS_FIELD = field(SAM_ERRORS_LSB, SAM_ERRORS_W);
  localparam word_t SAM_SEARCH_FIELD = field(SAM_SEARCH_LSB, SAM_SEARCH_W);
  localparam word_t SAM_TOL_FIELD = field(SAM_TOL_LSB, SAM_TOL_W);
  localparam word_t MISS_LIMIT_FIELD = field(MISS_LIMIT_LSB, MISS_LIMIT_W);
  localparam word_t SEARCH_LIMIT_FIELD = field(SEARCH_LIMIT_LSB, SEARCH_LIMIT_W);

  localparam word_t FORMAT_MASK = PAD_FIELD | BURST_FIELD | GAP_FIELD;
  localparam word_t SAM_MASK = PATTERN_FIELD | WEDGE_COUNT_FIELD;
  localparam word_t QUAL_MASK = QUAL_THR_FIELD | QUAL_COUNT_FIELD | SAM_ERRORS_FIELD
      | SAM_SEARCH_FIELD;
  localparam word_t WINDOW_MASK = SAM_TOL_FIELD | MISS_LIMIT_FIELD | SEARCH_LIMIT_FIELD;
  localparam word_t GATE_LEAD_MASK = field(GATE_LEAD_LSB, GATE_LEAD_W);
  localparam word_t ZONE_FREQ_MASK = field(0, FREQ_W);
  localparam word_t ZONE_PERIOD_MASK = field(0, PERIOD_W);

  // Bytes enabled by the strobes and kept to the register's fields.
  function automatic word_t merge(word_t old, word_t data, logic [WORD_BYTES-1:0] strobe,
                                  word_t mask);
    word_t bytes;
    for (int b = 0; b < WORD_BYTES; b++) begin
      bytes[8*b+:8] = {8{strobe[b]}};
    end
    return ((old & ~bytes) | (data & bytes)) & mask;
  endfunction

  // ACCESS DECODE
  logic                     access;
  logic                     aligned;
  logic                     hit_id;
  logic                     hit_ctrl;
  logic                     hit_status;
  logic                     hit_period;
  logic                     hit_format;
  logic                     hit_sam;
  logic                     hit_qual;
  logic                     hit_window;
  logic                     hit_lead;
  logic                     hit_events;
  logic                     hit_tb_lo;
  logic                     hit_tb_hi;
  logic                     hit_counter;
  logic                     hit_result;
  logic                     hit_zone;
  logic [COUNTER_SEL_W-1:0] counter_sel;
  logic [ RESULT_SEL_W-1:0] result_sel;
  logic [       ZONE_W-1:0] zone_index;
  logic                     zone_period;
  logic                     defined;
  logic                     write;
  logic                     read;

  assign access = rst_n && psel && penable;
  assign aligned = paddr[WORD_SEL_W-1:0] == '0;
  assign hit_id = paddr == SA_ID;
  assign hit_ctrl = paddr == SA_CTRL;
  assign hit_status = paddr == SA_STATUS;
  assign hit_period = paddr == SA_PERIOD_EST;
  assign hit_format = paddr == SA_FORMAT;
  assign hit_sam = paddr == SA_SAM;
  assign hit_qual = paddr == SA_QUAL;
  assign hit_window = paddr == SA_WINDOW;
  assign hit_lead = paddr == SA_GATE_LEAD;
  assign hit_events = paddr == SA_EVENTS;
  assign hit_tb_lo = paddr == SA_TB_LO;
  assign hit_tb_hi = paddr == SA_TB_HI;
  assign hit_counter = aligned && paddr >= SA_CNT_WEDGES && paddr <= SA_CNT_LOST;
  assign counter_sel = COUNTER_SEL_W'((paddr - SA_CNT_WEDGES) >> WORD_SEL_W);
  assign hit_result = aligned && paddr >= SA_RESULT0
      && paddr < SA_RESULT0 + SERVO_APB_ADDR_W'(WORD_BYTES * RESULT_WORDS);
  assign result_sel = RESULT_SEL_W'((paddr - SA_RESULT0) >> WORD_SEL_W);
  assign hit_zone = aligned && paddr >= SA_ZONE0
      && paddr < SA_ZONE0 + SERVO_APB_ADDR_W'(ZONE_BYTES * ZONES);
  assign zone_index = paddr[ZONE_SEL_LSB+:ZONE_W];
  assign zone_period = paddr[WORD_SEL_W];
  assign defined = hit_id || hit_ctrl || hit_status || hit_period || hit_format || hit_sam
      || hit_qual || hit_window || hit_lead || hit_events || hit_tb_lo || hit_tb_hi
      || hit_counter || hit_result || hit_zone;
  assign write = access && pwrite && defined;
  assign read = access && !pwrite && defined;

  assign pready = access;
  assign pslverr = access && !defined;

  // CONTROL
  logic enable;
  logic ctrl_write;

  assign ctrl_write = write && hit_ctrl;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable <= 1'b0;
    end else if (ctrl_write) begin
      enable <= pwdata[CTRL_ENABLE];
    end
  end

  // The search request is given only with enable 1 after the write, so a
  // write of both bits from IDLE gives enable_set and search_write together.
  assign cfg.enable = enable;
  assign cfg.enable_set = ctrl_write && pwdata[CTRL_ENABLE] && !enable;
  assign cfg.enable_clear = ctrl_write && !pwdata[CTRL_ENABLE] && enable;
  assign cfg.search_write = ctrl_write && pwdata[CTRL_SEARCH] && pwdata[CTRL_ENABLE];

  // FORMAT, WINDOWS AND THRESHOLDS
  word_t format_word;
  word_t sam_word;
  word_t qual_word;
  word_t window_word;
  word_t lead_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      format_word <= SR_FORMAT;
      sam_word    <= SR_SAM;
      qual_word   <= SR_QUAL;
      window_word <= SR_WINDOW;
      lead_word   <= SR_GATE_LEAD;
    end else if (write) begin
      if (hit_format) begin
        format_word <= merge(format_word, pwdata, pstrb, FORMAT_MASK);
      end
      if (hit_sam) begin
        sam_word <= merge(sam_word, pwdata, pstrb, SAM_MASK);
      end
      if (hit_qual) begin
        qual_word <= merge(qual_word, pwdata, pstrb, QUAL_MASK);
      end
      if (hit_window) begin
        window_word <= merge(window_word, pwdata, pstrb, WINDOW_MASK);
      end
      if (hit_lead) begin
        lead_word <= merge(lead_word, pwdata, pstrb, GATE_LEAD_MASK);
      end
    end
  end

  // ZONE TABLE
  logic [ZONES-1:0][  FREQ_W-1:0] zone_freq;
  logic [ZONES-1:0][PERIOD_W-1:0] zone_period_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int z = 0; z < ZONES; z++) begin
        zone_freq[z]         <= FREQ_W'(SR_ZONE_FREQ);
        zone_period_value[z] <= PERIOD_W'(SR_ZONE_PERIOD);
      end
    end else if (write && hit_zone) begin
      if (zone_period) begin
        zone_period_value[zone_index] <= PERIOD_W
            '(merge(word_t'(zone_period_value[zone_index]), pwdata, pstrb, ZONE_PERIOD_MASK));
      end else begin
        zone_freq[zone_index] <=
            FREQ_W'(merge(word_t'(zone_freq[zone_index]), pwdata, pstrb, ZONE_FREQ_MASK));
      end
    end
  end

  // LIVE VALUES
  // Each entry is clamped on its own, so that only the zone mux lies between
  // zone_sel and the sample path's phase.
  logic [ZONES-1:0][FREQ_W-1:0] zone_freq_clamped;

  always_comb begin
    for (int z = 0; z < ZONES; z++) begin
      if (zone_freq[z] < FREQ_MIN) begin
        zone_freq_clamped[z] = FREQ_MIN;
      end else if (zone_freq[z] > FREQ_MAX) begin
        zone_freq_clamped[z] = FREQ_MAX;
      end else begin
        zone_freq_clamped[z] = zone_freq[z];
      end
    end
  end

  // The zone entry is looked up with zone_sel of the clock before. A change
  // of zone_sel is a restart request, so in the clocks before any rise both
  // values are the same, and the register keeps the port off the lane
  // offsets' adders.
  logic [ZONE_W-1:0] zone_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zone_q <= '0;
    end else begin
      zone_q <= zone_sel;
    end
  end

  assign cfg.live.freq = zone_freq_clamped[zone_q];
  assign cfg.live.period = zone_period_value[zone_q];
  assign cfg.live.zone = zone_q;
  assign cfg.live.pad = format_word[PAD_LSB+:PAD_W];
  assign cfg.live.burst = format_word[BURST_LSB+:BURST_W];
  assign cfg.live.gap = format_word[GAP_LSB+:GAP_W];
  assign cfg.live.sam_pattern = sam_word[SAM_PATTERN_LSB+:SAM_BITS];
  assign cfg.live.wedge_count = sam_word[WEDGE_COUNT_LSB+:WEDGE_W];
  assign cfg.live.qual_thr = qual_word[QUAL_THR_LSB+:QUAL_THR_W];
  assign cfg.live.qual_count = qual_word[QUAL_COUNT_LSB+:QUAL_COUNT_W];
  assign cfg.live.sam_errors = qual_word[SAM_ERRORS_LSB+:SAM_ERRORS_W];
  assign cfg.live.sam_search = qual_word[SAM_SEARCH_LSB+:SAM_SEARCH_W];
  assign cfg.live.sam_tol = window_word[SAM_TOL_LSB+:SAM_TOL_W];
  assign cfg.live.miss_limit = window_word[MISS_LIMIT_LSB+:MISS_LIMIT_W];
  assign cfg.live.search_limit = window_word[SEARCH_LIMIT_LSB+:SEARCH_LIMIT_W];
  assign cfg.live.gate_lead = lead_word[GATE_LEAD_LSB+:GATE_LEAD_W];

  // EVENT STICKY BITS
  // An event in the clock of a clearing write leaves its bit set.
  logic [EVENTS-1:0] sticky;
  logic [EVENTS-1:0] sticky_clear;

  assign sticky_clear = (write && hit_events) ? pwdata[EVENTS-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky <= '0;
    end else begin
      sticky <= (sticky & ~sticky_clear) | cfg.events;
    end
  end

  // TIMEBASE
  logic [TB_HI_W-1:0] tb_hi;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tb_hi <= '0;
    end else if (read && hit_tb_lo) begin
      tb_hi <= cfg.timebase[TB_W-1:TB_LO_W];
    end
  end

  // COUNTERS
  // A write in the clock of an increment wins, so the counter reads 0.
  logic [COUNTERS-1:0][APB_DATA_W-1:0] counter;
  logic [COUNTERS-1:0]                 bump;
  logic [COUNTERS-1:0]                 clear;

  assign bump[C_WEDGES] = cfg.events[EV_RESULT];
  assign bump[C_SAMS]   = cfg.events[EV_SAM_FOUND];
  assign bump[C_MISSES] = cfg.events[EV_MISS];
  assign bump[C_PARITY] = res.result_valid && res.result.found && res.result.parity_err;
  assign bump[C_LOST]   = cfg.events[EV_LOST];

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    assign clear[c] = write && hit_counter && counter_sel == COUNTER_SEL_W'(c);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        counter[c] <= '0;
      end else if (clear[c]) begin
        counter[c] <= '0;
      end else if (bump[c] && counter[c] != '1) begin
        counter[c] <= counter[c] + APB_DATA_W'(1);
      end
    end
  end

  // LAST RESULT
  // The result unit holds its result between results, so that register is the
  // last-result set and a read in the result clock already sees the new one.
  servo_result_t last;
  word_t         result_word0;

  assign last = res.result;

  always_comb begin
    result_word0                            = '0;
    result_word0[R0_FOUND]                  = last.found;
    result_word0[R0_COASTED]                = last.coasted;
    result_word0[R0_LOST]                   = last.lost;
    result_word0[R0_ZONE_CHANGE]            = last.zone_change;
    result_word0[R0_RESTART]                = last.restart;
    result_word0[R0_PARITY_ERR]             = last.parity_err;
    result_word0[R0_WEDGE_MISMATCH]         = last.wedge_mismatch;
    result_word0[R0_ZERO_DEN]               = last.zero_den;
    result_word0[R0_MODE_LSB+:2]            = last.mode;
    result_word0[R0_ZONE_LSB+:ZONE_W]       = last.zone;
    result_word0[R0_REL_MIN_LSB+:SRV_REL_W] = last.rel_min;
  end

  // HOLDING SET
  // Loaded by a RESULT0 read only, from which RESULT1 to RESULT8 are read.
  typedef struct packed {
    logic [TRACK_W-1:0] track;
    logic [WEDGE_W-1:0] wedge;
    logic [AMP_W-1:0]   a;
    logic [AMP_W-1:0]   b;
    logic [AMP_W-1:0]   c;
    logic [AMP_W-1:0]   d;
    logic [DIFF_W-1:0]  n;
    logic [DIFF_W-1:0]  q;
    logic [PES_W-1:0]   pes_n;
    logic [PES_W-1:0]   pes_q;
    logic [31:0]        anchor;
    logic [31:0]        interval;
  } held_t;

  held_t held;
  logic  copy;

  assign copy = read && hit_result && result_sel == RESULT_SEL_W'(RW_FLAGS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else if (copy) begin
      held.track    <= last.track;
      held.wedge    <= last.wedge;
      held.a        <= last.a;
      held.b        <= last.b;
      held.c        <= last.c;
      held.d        <= last.d;
      held.n        <= last.n;
      held.q        <= last.q;
      held.pes_n    <= last.pes_n;
      held.pes_q    <= last.pes_q;
      held.anchor   <= last.anchor;
      held.interval <= last.interval;
    end
  end

  word_t result_word;

  always_comb begin
    result_word = '0;
    case (int'(result_sel))
      RW_TRACK: begin
        result_word[TRACK_W-1:0]           = held.track;
        result_word[R1_WEDGE_LSB+:WEDGE_W] = held.wedge;
      end
      RW_AB:       result_word = {held.b, held.a};
      RW_CD:       result_word = {held.d, held.c};
      RW_N:        result_word = {{(APB_DATA_W - DIFF_W) {held.n[DIFF_W-1]}}, held.n};
      RW_Q:        result_word = {{(APB_DATA_W - DIFF_W) {held.q[DIFF_W-1]}}, held.q};
      RW_PES:      result_word = {held.pes_q, held.pes_n};
      RW_ANCHOR:   result_word = held.anchor;
      RW_INTERVAL: result_word = held.interval;
      RW_FLAGS:    result_word = result_word0;
      default:     result_word = '0;
    endcase
  end

  // READ DATA
  always_comb begin
    prdata = '0;
    if (read) begin
      if (hit_id) begin
        prdata = SERVO_ID;
      end
      if (hit_ctrl) begin
        prdata[CTRL_ENABLE] = enable;
      end
      if (hit_status) begin
        prdata[STATUS_MODE_LSB+:2]           = cfg.mode;
        prdata[STATUS_GATE]                  = cfg.gate;
        prdata[STATUS_MISSES_LSB+:MISS_W]    = cfg.misses;
        prdata[STATUS_HELD]                  = cfg.expected_held;
        prdata[STATUS_EXPECTED_LSB+:WEDGE_W] = cfg.expected;
      end
      if (hit_period) begin
        prdata[PERIOD_W-1:0] = cfg.period_est;
      end
      if (hit_format) begin
        prdata = format_word;
      end
      if (hit_sam) begin
        prdata = sam_word;
      end
      if (hit_qual) begin
        prdata = qual_word;
      end
      if (hit_window) begin
        prdata = window_word;
      end
      if (hit_lead) begin
        prdata = lead_word;
      end
      if (hit_events) begin
        prdata[EVENTS-1:0] = sticky;
      end
      if (hit_tb_lo) begin
        prdata = cfg.timebase[TB_LO_W-1:0];
      end
      if (hit_tb_hi) begin
        prdata[TB_HI_W-1:0] = tb_hi;
      end
      for (int c = 0; c < COUNTERS; c++) begin
        if (hit_counter && counter_sel == COUNTER_SEL_W'(c)) begin
          prdata = counter[c];
        end
      end
      if (hit_result) begin
        prdata = result_word;
      end
      if (hit_zone && zone_period) begin
        prdata[PERIOD_W-1:0] = zone_period_value[zone_index];
      end
      if (hit_zone && !zone_period) begin
        prdata[FREQ_W-1:0] = zone_freq[zone_index];
      end
    end
  end

endmodule
