package tcr_servo_tb_pkg;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  // SERVO CHANNEL MODEL
  import "DPI-C" function void tcr_sv_chan_start(input real spc, input real ppm, input real phase,
                                                 input real snr_db, input int seed, input int pre,
                                                 input int pad, input int burst, input int gap,
                                                 input int sam_pattern);
  import "DPI-C" function void tcr_sv_chan_wedge(input real start_cell, input int track,
                                                 input int wedge, input real offtrack,
                                                 input int flags, input int sam_errors);
  import "DPI-C" function real tcr_sv_chan_sample_of_cell(input real position);
  import "DPI-C" function real tcr_sv_chan_sam_cell(input real start_cell);
  import "DPI-C" function void tcr_sv_chan_retune(input real spc);
  import "DPI-C" function longint unsigned tcr_sv_chan_next();
  import "DPI-C" function real tcr_sv_float_pes_n(input real offtrack);
  import "DPI-C" function real tcr_sv_float_pes_q(input real offtrack);

  // TWIN
  import "DPI-C" function void tcr_sv_twin_reset();
  import "DPI-C" function void tcr_sv_twin_clock(input longint unsigned adc, input int zone_sel,
                                                 input int access, input int write,
                                                 input int addr, input int unsigned wdata,
                                                 input int strb);
  import "DPI-C" function int unsigned tcr_sv_twin_out(input int field);

  // FIELDS
  // Indices of the twin's enum tcr_sv_field, in its order.
  localparam int F_GATE = 0;
  localparam int F_VALID = 1;
  localparam int F_FOUND = 2;
  localparam int F_COASTED = 3;
  localparam int F_LOST = 4;
  localparam int F_ZONE_CHANGE = 5;
  localparam int F_RESTART = 6;
  localparam int F_PARITY_ERR = 7;
  localparam int F_WEDGE_MISMATCH = 8;
  localparam int F_ZERO_DEN = 9;
  localparam int F_MODE = 10;
  localparam int F_ZONE = 11;
  localparam int F_TRACK = 12;
  localparam int F_WEDGE = 13;
  localparam int F_REL_MIN = 14;
  localparam int F_A = 15;
  localparam int F_B = 16;
  localparam int F_C = 17;
  localparam int F_D = 18;
  localparam int F_N = 19;
  localparam int F_Q = 20;
  localparam int F_PES_N = 21;
  localparam int F_PES_Q = 22;
  localparam int F_ANCHOR = 23;
  localparam int F_INTERVAL = 24;
  localparam int F_EVT_SAM_FOUND = 25;
  localparam int F_EVT_RESULT = 26;
  localparam int F_EVT_MISS = 27;
  localparam int F_EVT_LOST = 28;
  localparam int F_EVT_SEARCH_TIMEOUT = 29;
  localparam int F_EVT_LATE_GATE = 30;
  localparam int F_EVT_ZONE_CHANGE = 31;
  localparam int F_PRDATA = 32;
  localparam int F_PSLVERR = 33;
  localparam int F_STATE_MODE = 34;
  localparam int F_STATE_PRED_LO = 35;
  localparam int F_STATE_PRED_HI = 36;
  localparam int F_STATE_CLOCK_LO = 37;
  localparam int FIELDS = 38;
  localparam int PORT_FIELDS = 34;
  localparam int F_EVT_FIRST = F_EVT_SAM_FOUND;

  typedef bit [31:0] fields_t[FIELDS];

  localparam string FIELD_NAME[FIELDS] = '{
      "servo_gate", "srv_valid", "srv_found", "srv_coasted", "srv_lost", "srv_zone_change",
      "srv_restart", "srv_parity_err", "srv_wedge_mismatch", "srv_zero_den", "srv_mode",
      "srv_zone", "srv_track", "srv_wedge", "srv_rel_min", "srv_a", "srv_b", "srv_c", "srv_d",
      "srv_n", "srv_q", "srv_pes_n", "srv_pes_q", "srv_anchor", "srv_interval", "evt_sam_found",
      "evt_result", "evt_miss", "evt_lost", "evt_search_timeout", "evt_late_gate",
      "evt_zone_change", "prdata", "pslverr", "mode", "pred_lo", "pred_hi", "clock"
  };

  // CHANNEL FLAGS
  localparam int WF_SAM_ERRORS = 1;
  localparam int WF_PARITY = 2;
  localparam int WF_NO_BURSTS = 4;
  localparam int WF_NO_SAM = 8;

  // MODES
  localparam int MODE_IDLE_V = 0;
  localparam int MODE_SEARCH_V = 1;
  localparam int MODE_TRACK_V = 2;

  // FIELD GEOMETRY IN CELLS
  localparam int SAM_CELLS = 32;
  localparam int GRAY_CELLS = 62;
  localparam int RESULT_TO_FALL = RESULT_LATENCY - 1;  // fall is W + 1, result W + RESULT_LATENCY

  // ERROR REPORTING
  int errors;
  int error_limit = 8;
  longint now = -1;  // DUT clock being checked, -1 in reset

  function automatic void fail(string message);
    errors++;
    $error("clock %0d: %s", now, message);
    if (errors >= error_limit) $fatal(1, "%0d errors, test stopped", errors);
  endfunction

  function automatic string hex(int field, bit [31:0] value);
    return $sformatf("%s 0x%0h", FIELD_NAME[field], value);
  endfunction

  // RANDOM NUMBERS
  class tcr_servo_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = seed * 32'h9E37_79B9 + 32'h6D2B_79F5;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int below(int n);
      return int'(next() % n);
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function real uniform(real low, real high);
      return low + (high - low) * real'(next() % 1_000_000) / 1_000_000.0;
    endfunction
  endclass

  // APB ACCESS
  class tcr_servo_apb_item;
    bit write;
    bit [SERVO_APB_ADDR_W-1:0] addr;
    bit [31:0] data;
    bit [3:0] strb;
    longint at_cycle = -1;  // bench cycle of the access phase, -1 for the next free one
    bit done;
    bit [31:0] rdata;
    bit error;
    longint clock;  // DUT clock of the access phase
  endclass

  // PLANNED WEDGE
  typedef struct {
    real start_cell;
    int track;
    int wedge;
    real offtrack;
    int flags;
    int sam_errors;
  } wedge_plan_t;

  // HISTORY OF ONE SIDE
  // Gate edges, events and results by DUT clock, kept separately for the
  // design and for the twin.
  class tcr_servo_result;
    longint clock;
    fields_t f;
  endclass

  class tcr_servo_history;
    longint rises[$];
    longint falls[$];
    longint late[$];
    longint events[7][$];
    tcr_servo_result results[$];
    bit gate;

    function void clear();
      rises.delete();
      falls.delete();
      late.delete();
      foreach (events[i]) events[i].delete();
      results.delete();
    endfunction

    function void add(longint clock, const ref fields_t f);
      bit new_gate = f[F_GATE][0];
      if (new_gate && !gate) rises.push_back(clock);
      if (!new_gate && gate) falls.push_back(clock);
      gate = new_gate;
      for (int i = 0; i < 7; i++) if (f[F_EVT_FIRST+i][0]) events[i].push_back(clock);
      if (f[F_VALID][0]) begin
        tcr_servo_result r = new();
        r.clock = clock;
        r.f = f;
        results.push_back(r);
      end
    endfunction

    function int count(int field);
      return events[field-F_EVT_FIRST].size();
    endfunction

    function longint last_event(int field);
      int n = events[field-F_EVT_FIRST].size();
      return n == 0 ? -1 : events[field-F_EVT_FIRST][n-1];
    endfunction

    function int events_between(int field, longint first, longint last);
      int n = 0;
      int e = field - F_EVT_FIRST;
      for (int i = 0; i < events[e].size(); i++)
        if (events[e][i] >= first && events[e][i] <= last) n++;
      return n;
    endfunction

    function tcr_servo_result result_after(longint clock);
      foreach (results[i]) if (results[i].clock > clock) return results[i];
      return null;
    endfunction
  endclass

  // INPUT DRIVER
  // Drives every input of a cycle right after the rising edge that starts it,
  // from requests that tests place at that edge.
  class tcr_servo_driver;
    virtual tcr_servo_tb_if vif;
    tcr_servo_rng rng;

    // reset
    int reset_left;
    bit in_reset = 1'b1;
    longint clock0_cycle = -1;

    // channel
    bit chan_on;
    longint chan_clocks;
    longint chan_base;  // channel sample at DUT sample 0
    real retune_spc;  // applied with the samples of the next cycle when above 0
    int zone;
    int zone_next;
    wedge_plan_t plan[$];
    int lookahead = 8192;  // samples

    // APB
    tcr_servo_apb_item queue[$];
    tcr_servo_apb_item current;
    int apb_state;  // 0 idle, 1 setup, 2 access

    function new(virtual tcr_servo_tb_if vif, int seed);
      this.vif = vif;
      rng = new(seed ^ 32'h5A5A_1001);
    endfunction

    function longint chan_sample();
      return 8 * chan_clocks;
    endfunction

    task drive();
      // reset
      if (reset_left > 0) begin
        vif.rst_n = 1'b0;
        reset_left--;
        in_reset = 1'b1;
      end else begin
        vif.rst_n = 1'b1;
        if (in_reset) begin
          clock0_cycle = vif.cycle;
          chan_base = chan_sample();
        end
        in_reset = 1'b0;
      end

      // zone and synthesizer
      if (zone_next != zone) zone = zone_next;
      vif.zone_sel = ZONE_W'(zone);
      if (retune_spc > 0.0) begin
        if (chan_on) tcr_sv_chan_retune(retune_spc);
        retune_spc = 0.0;
      end

      // samples
      if (chan_on) begin
        while (plan.size() != 0 &&
               tcr_sv_chan_sample_of_cell(plan[0].start_cell) < real'(chan_sample() + lookahead))
        begin
          wedge_plan_t w = plan.pop_front();
          if (tcr_sv_chan_sample_of_cell(w.start_cell) < real'(chan_sample()))
            $fatal(1, "wedge %0d at cell %0.1f planned after its samples were read", w.wedge,
                   w.start_cell);
          tcr_sv_chan_wedge(w.start_cell, w.track, w.wedge, w.offtrack, w.flags, w.sam_errors);
        end
        vif.adc_data = 48'(tcr_sv_chan_next());
        chan_clocks++;
      end else vif.adc_data = 48'(rng.next());

      // APB
      if (apb_state == 1) begin
        vif.penable = 1'b1;
        apb_state = 2;
      end else begin
        current = null;
        if (queue.size() != 0 && queue[0].at_cycle >= 0 && queue[0].at_cycle <= vif.cycle)
          $fatal(1, "APB access for cycle %0d cannot be placed, cycle %0d", queue[0].at_cycle,
                 vif.cycle);
        if (queue.size() != 0 && (queue[0].at_cycle < 0 || queue[0].at_cycle == vif.cycle + 1))
        begin
          current = queue.pop_front();
          vif.psel = 1'b1;
          vif.penable = 1'b0;
          vif.pwrite = current.write;
          vif.paddr = current.addr;
          vif.pwdata = current.write ? current.data : rng.next();
          vif.pstrb = current.write ? current.strb : 4'h0;
          vif.pprot = 3'(rng.below(8));
          apb_state = 1;
        end else begin
          vif.psel = 1'b0;
          vif.penable = 1'b0;
          apb_state = 0;
        end
      end
    endtask

    // The access phase of the current item has been sampled.
    function void complete(bit [31:0] rdata, bit error, longint clock);
      if (current == null) return;
      current.rdata = rdata;
      current.error = error;
      current.clock = clock;
      current.done = 1'b1;
    endfunction
  endclass

  // ONE CLOCK AT THE PORTS
  typedef struct {
    bit rst_n;
    bit [63:0] adc;
    int zone_sel;
    bit psel;
    bit penable;
    bit pwrite;
    bit [SERVO_APB_ADDR_W-1:0] paddr;
    bit [31:0] pwdata;
    bit [3:0] pstrb;
    bit pready;
    fields_t dut;
    bit unknown_control;  // gate, valid, events
    bit unknown_result;  // srv_* fields
    bit unknown_apb;  // pready, pslverr, prdata
  } tcr_servo_sample_t;

  // SCOREBOARD
  // Steps the twin with the inputs of every clock and compares the design's
  // outputs of that clock with the twin's.
  class tcr_servo_scoreboard;
    longint clock = -1;
    int reset_clocks;  // reset clocks so far, from 0
    longint clock_before_reset = -1;
    fields_t twin;
    fields_t dut;
    fields_t held;  // srv_* fields of the design since its last result
    tcr_servo_history dut_hist;
    tcr_servo_history twin_hist;
    longint pred_clock[$];  // twin clock of each SAM or miss
    longint pred[$];  // floor(P) two clocks after it
    longint pred_due = -1;
    int compared;
    int results;
    int reads_checked;
    int reads_skipped;
    longint last_change = -1000;  // last twin gate edge, event, result or register write
    longint held_read_clock[$];
    int held_read_addr[$];
    bit [31:0] held_read_dut[$];
    bit [31:0] held_read_twin[$];

    function new();
      dut_hist = new();
      twin_hist = new();
      foreach (held[i]) held[i] = 0;
    endfunction

    function longint pred_now();
      return (longint'(twin[F_STATE_PRED_HI][7:0]) << 32) | longint'(twin[F_STATE_PRED_LO]);
    endfunction

    function void step(const ref tcr_servo_sample_t s);
      if (!s.rst_n) begin
        now = -1;
        tcr_sv_twin_reset();
        for (int i = 0; i < FIELDS; i++) twin[i] = tcr_sv_twin_out(i);
        reset_clocks = clock >= 0 ? 0 : reset_clocks + 1;
        if (clock >= 0) clock_before_reset = clock;
        for (int i = F_GATE; i <= F_EVT_FIRST + 6; i++)
          if ((i <= F_VALID || i >= F_EVT_FIRST) && s.dut[i] != twin[i])
            fail($sformatf("reset clock %0d after clock %0d: %s is 0x%0h, twin 0x%0h", reset_clocks,
                           clock_before_reset, FIELD_NAME[i], s.dut[i], twin[i]));
        if (s.pready)
          fail($sformatf("reset clock %0d after clock %0d: pready high", reset_clocks,
                         clock_before_reset));
        clock = -1;
        foreach (held[i]) held[i] = 0;
        settle_reads(1'b1);
        last_change = -1000;
        dut_hist.gate = 1'b0;
        twin_hist.gate = 1'b0;
        return;
      end
      clock++;
      now = clock;
      dut = s.dut;
      tcr_sv_twin_clock(s.adc, s.zone_sel, int'(s.psel && s.penable), int'(s.pwrite),
                        int'(s.paddr), s.pwdata, int'(s.pstrb));
      for (int i = 0; i < FIELDS; i++) twin[i] = tcr_sv_twin_out(i);
      if (longint'(twin[F_STATE_CLOCK_LO]) != (clock & 32'hFFFF_FFFF))
        fail($sformatf("twin clock %0d, bench clock %0d", twin[F_STATE_CLOCK_LO], clock));
      if (twin[F_GATE] != twin_hist.gate || twin[F_VALID][0] || (s.psel && s.penable && s.pwrite))
        last_change = clock;
      for (int i = 0; i < 7; i++) if (twin[F_EVT_FIRST+i][0]) last_change = clock;
      compare(s);
      settle_reads(1'b0);
      dut_hist.add(clock, dut);
      twin_hist.add(clock, twin);

      // prediction after each SAM or miss
      if (twin[F_EVT_SAM_FOUND][0] || twin[F_EVT_MISS][0]) begin
        pred_clock.push_back(clock);
        pred_due = clock + 2;
      end
      if (clock == pred_due) pred.push_back(pred_now());
    endfunction

    function void compare(const ref tcr_servo_sample_t s);
      bit result = twin[F_VALID][0] || dut[F_VALID][0];
      compared++;
      if (s.unknown_control) fail("servo_gate, srv_valid or an event unknown");
      for (int i = F_GATE; i <= F_VALID; i++) check(i);
      for (int i = F_EVT_FIRST; i < F_EVT_FIRST + 7; i++) check(i);

      // result fields, which must also hold between results
      if (result) begin
        results++;
        if (s.unknown_result) fail("srv_* field unknown with srv_valid");
        for (int i = F_FOUND; i <= F_INTERVAL; i++) check(i);
        for (int i = F_FOUND; i <= F_INTERVAL; i++) held[i] = dut[i];
      end else
        for (int i = F_FOUND; i <= F_INTERVAL; i++)
          if (dut[i] != held[i])
            fail($sformatf("%s changed to 0x%0h without srv_valid, held 0x%0h", FIELD_NAME[i],
                           dut[i], held[i]));

      // APB
      if (s.psel && s.penable) begin
        if (s.unknown_apb) fail("pready, pslverr or prdata unknown in an access phase");
        if (!s.pready) fail($sformatf("pready low in the access phase at 0x%03h", s.paddr));
        check(F_PSLVERR);
        // STATUS and PERIOD_EST may show a change a few clocks late or early,
        // so their compare waits until it is known that no change lies
        // within 64 clocks of the read.
        if (!s.pwrite && !twin[F_PSLVERR][0] && (s.paddr == SA_STATUS || s.paddr == SA_PERIOD_EST))
        begin
          held_read_clock.push_back(clock);
          held_read_addr.push_back(int'(s.paddr));
          held_read_dut.push_back(dut[F_PRDATA]);
          held_read_twin.push_back(twin[F_PRDATA]);
        end else if (!s.pwrite && !twin[F_PSLVERR][0]) begin
          reads_checked++;
          if (dut[F_PRDATA] != twin[F_PRDATA])
            fail($sformatf("read of 0x%03h: prdata 0x%08h, twin 0x%08h", s.paddr, dut[F_PRDATA],
                           twin[F_PRDATA]));
        end
      end
    endfunction

    function void settle_reads(bit all);
      while (held_read_clock.size() != 0 && (all || held_read_clock[0] + 64 < clock)) begin
        longint at = held_read_clock.pop_front();
        int addr = held_read_addr.pop_front();
        bit [31:0] seen = held_read_dut.pop_front();
        bit [31:0] expected = held_read_twin.pop_front();
        if (last_change >= at - 64) reads_skipped++;
        else begin
          reads_checked++;
          if (seen != expected)
            fail($sformatf("read of 0x%03h in clock %0d: prdata 0x%08h, twin 0x%08h", addr, at,
                           seen, expected));
        end
      end
    endfunction

    function void check(int i);
      if (dut[i] != twin[i])
        fail($sformatf("%s is 0x%0h, twin 0x%0h", FIELD_NAME[i], dut[i], twin[i]));
    endfunction

    function string summary();
      return $sformatf(
          "%0d clocks compared, %0d results, %0d register reads (%0d near a change not compared), %0d SAMs, %0d misses, %0d lost, %0d timeouts, %0d late gates, %0d zone changes",
          compared, results, reads_checked, reads_skipped, twin_hist.count(F_EVT_SAM_FOUND),
          twin_hist.count(F_EVT_MISS), twin_hist.count(F_EVT_LOST),
          twin_hist.count(F_EVT_SEARCH_TIMEOUT), twin_hist.count(F_EVT_LATE_GATE),
          twin_hist.count(F_EVT_ZONE_CHANGE));
    endfunction
  endclass

endpackage
