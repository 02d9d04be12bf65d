module tcr_itr_tb;
  import tcr_pkg::*;

  localparam longint FRAC_ONE = longint'(1) << NCO_FRAC_W;
  localparam longint NEVER = -1;
  localparam longint START_DELAY = longint'(ITR_START_DELAY);
  localparam longint SHORT_LENGTHS[12] = '{1, 2, 11, 12, 13, 14, 15, 16, 17, 30, 57, 200};

  typedef longint cycle_list_t[$];
  typedef logic [LANES-1:0][SAMPLE_W-1:0] word_sample_t;
  typedef logic [LANES-1:0] word_gate_t;
  typedef logic [LANES*ADC_W-1:0] adc_word_t;

  // SCENARIO OF ONE READ
  class read_c;
    longint r;
    longint f;
    longint omega;
    longint phase;
    bit zone_error;
    bit loop;  // timing loop running, otherwise frozen
    bit sine;  // clean 2T preamble instead of random samples
    real ppm;  // bit rate offset of the sine
    real start_bit;  // 2T phase of the sine in bits
    int kp_acq;
    int ki_acq;
    longint planned[$];  // bit positions from the NCO, loop reads only
    int sectors;  // sectors found under this gate
    longint fall_after_last;  // fall cycle less the last sector's last-tap cycle
    longint fall_after_start;  // used when no sector is found
    int low_cycles;  // gate low time before the next rise
    bit b2b_error;  // answer back-to-back requests with a zone error
    int found_word;  // output word after which the first mark is reported
    bit early_found;  // report a stale mark after word 3
    int words_seen;

    longint detect_word;  // word completing the 2T run
    longint landing_bit;  // first bit after the zero-phase jump
    cycle_list_t req_seen;
    cycle_list_t lastref_seen;
    cycle_list_t first_bit;  // bit indices, not cycles

    function new();
      r = NEVER;
      f = NEVER;
      detect_word = NEVER;
      landing_bit = NEVER;
    endfunction

    function longint position(longint k);
      if (loop)
        return (k < planned.size()) ? planned[k] : planned[$] + (k - planned.size() + 1) * omega;
      return phase + k * omega;
    endfunction

    // Bits of the sine per ADC sample and timing error of bit k, in bits.
    function real true_step();
      return real'(omega) / FRAC_ONE / (1.0 + ppm * 1e-6);
    endfunction

    function real timing_error(longint k);
      real b = real'(position(k)) / FRAC_ONE / true_step() - start_bit;
      return b - $floor(b + 0.5);
    endfunction

    function longint last_tap_cycle(longint k);
      longint n = position(k) >>> NCO_FRAC_W;
      return r + START_DELAY + ((n + 4) >>> 3);
    endfunction
  endclass

  logic                   clk = 1'b0;
  logic                   rst_n;
  logic [LANES*ADC_W-1:0] adc_data;
  logic                   read_gate;

  tcr_snap_if snap ();
  tcr_syncpos_if syncpos ();
  tcr_cfg_if cfg ();
  tcr_ted_if ted ();
  tcr_sample_if out ();
  tcr_lastref_if lastref ();
  tcr_adapt_if adapt ();

  tcr_itr dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_data (adc_data),
      .read_gate(read_gate),
      .snap     (snap.requester),
      .syncpos  (syncpos.sink),
      .cfg      (cfg.unit),
      .ted      (ted.itr),
      .out      (out.source),
      .lastref  (lastref.source),
      .adapt    (adapt.itr)
  );

  // No tracking errors reach the unit here; the loop runs on acquisition alone.
  initial begin
    cfg.qual_len      = '0;
    cfg.acq_limit     = '0;
    cfg.search_window = '0;
    cfg.freeze_timing = 1'b1;
    cfg.freeze_gain   = 1'b1;
    cfg.freeze_dc     = 1'b1;
    cfg.freeze_lms    = 1'b1;
    ted.track_set     = 1'b0;
    ted.track_word    = '0;
    ted.error_valid   = 1'b0;
    ted.error_tag     = '0;
    ted.error         = '0;
    ted.error_hold    = 1'b0;
  end

  always #5 clk = ~clk;

  adc_word_t                    adc_hist                                               [longint];
  read_c                        reads                                                  [$];

  longint                       cycle = 0;
  read_c                        cur;
  bit                           busy = 1'b0;
  bit                           fallen;
  longint                       ready_from = NEVER;
  longint                       error_at = NEVER;
  logic      [     OMEGA_W-1:0] snap_omega;
  logic      [  NCO_FRAC_W-1:0] snap_phase;
  logic      [LOOP_SHIFT_W-1:0] snap_kp_acq;
  logic      [LOOP_SHIFT_W-1:0] snap_ki_acq;
  longint                       sine_origin = NEVER;  // cycle of the read's ADC word 0
  read_c                        sine_read;
  longint                       found_at = NEVER;
  longint                       found_bit;
  longint                       fall_at = NEVER;
  int                           errors = 0;
  int                           words_checked = 0;
  int                           sectors_checked = 0;

  typedef struct {
    word_sample_t sample;
    word_gate_t           gate;
    logic                 read_start;
    logic                 sector_start;
    logic                 read_end;
  } word_t;

  word_t out_words[$];

  always @(posedge clk) cycle <= cycle + 1;

  // CYCLE WATCHDOG
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "tcr_itr_tb: cycle watchdog at %0d cycles", cycle);
    end
  end

  // STIMULUS AT THE START OF EACH CYCLE
  always @(posedge clk) begin
    #1;
    for (int i = 0; i < LANES; i++) begin
      if (sine_read != null && sine_origin != NEVER) begin
        adc_data[i*ADC_W+:ADC_W] = ADC_W'(sine_sample(sine_read, 8 * (cycle - sine_origin) + i));
      end else begin
        adc_data[i*ADC_W+:ADC_W] = ADC_W'($urandom);
      end
    end
    adc_hist[cycle] = adc_data;
    snap.ready = (ready_from != NEVER) && (cycle >= ready_from);
    snap.error = cycle == error_at;
    snap.data = '0;
    snap.data[F_OMEGA+:OMEGA_W] = snap_omega;
    snap.data[F_START_PHASE+:NCO_FRAC_W] = snap_phase;
    snap.data[F_KP_ACQ+:LOOP_SHIFT_W] = snap_kp_acq;
    snap.data[F_KI_ACQ+:LOOP_SHIFT_W] = snap_ki_acq;
    syncpos.found = cycle == found_at;
    syncpos.first_bit = BIT_IDX_W'(found_bit);
  end

  // 2T SINE
  // Bit centres of the sine lie at the 2T pattern's zero phase, so a locked loop
  // samples its peaks and zero crossings.
  localparam real SINE_AMPLITUDE = 20.0;  // ADC LSBs
  localparam real PI = 3.14159265358979323846;

  function automatic int sine_sample(read_c rd, longint m);
    real t = real'(m) / rd.true_step() - rd.start_bit;
    return int'($floor(SINE_AMPLITUDE * $cos(PI / 2.0 * t) + 0.5));
  endfunction

  // REFERENCE INTERPOLATION
  function automatic int adc_sample(read_c rd, longint m);
    adc_word_t word = adc_hist[rd.r+START_DELAY+(m>>>3)];
    return int'($signed(word[int'(m&7)*ADC_W+:ADC_W]));
  endfunction

  function automatic int expected_bit(read_c rd, longint k);
    return interpolate(rd, rd.position(k));
  endfunction

  function automatic int interpolate(read_c rd, longint p);
    longint n = p >>> NCO_FRAC_W;
    logic [5:0] f6 = 6'((p >> (NCO_FRAC_W - 6)) & 63);
    int sum = 32;
    for (int t = 0; t < INTERP_TAPS; t++) begin
      sum += int'(tcr_interp_pkg::coef(f6, 3'(t))) * adc_sample(rd, n - 3 + t);
    end
    sum = sum >>> 6;
    if (sum > 127) sum = 127;
    if (sum < -128) sum = -128;
    return sum;
  endfunction

  // TIMING LOOP MODEL
  // The loop as the specification states it, per ADC word, with no tracking
  // errors and no freezing. Its bit positions must equal the NCO's.
  localparam longint STEP_MIN = FRAC_ONE;
  localparam longint STEP_MAX = 19_173_961;
  localparam longint JUMP_LATENCY = 12;  // A(w_d) to the jump's first ADC word
  localparam longint ACQ_LATENCY = 5;  // group m to the ADC word of its error
  localparam int TAN_LIMIT[32] = '{
      13,
      38,
      63,
      88,
      114,
      139,
      165,
      191,
      217,
      243,
      270,
      297,
      324,
      352,
      381,
      410,
      439,
      469,
      500,
      531,
      564,
      597,
      631,
      666,
      703,
      740,
      779,
      820,
      862,
      905,
      951,
      999
  };

  function automatic longint clamp(longint value, longint low, longint high);
    return value < low ? low : value > high ? high : value;
  endfunction

  function automatic longint absolute(longint value);
    return value < 0 ? -value : value;
  endfunction

  function automatic longint cosine(int f);
    return longint'($floor(256.0 * $cos(PI * real'(f) / 128.0) + 0.5));
  endfunction

  function automatic void model_loop(read_c rd, ref longint model[$]);
    longint omega = rd.omega;
    longint integ[longint];
    longint errors_at[longint];
    longint low = clamp((omega << 16) - (omega << 8), 64'sd1 << 40, ((STEP_MAX + 1) << 16) - 1);
    longint high = clamp((omega << 16) + (omega << 8), 64'sd1 << 40, ((STEP_MAX + 1) << 16) - 1);
    longint p = rd.phase;
    longint y[$];
    longint v[$];
    int run = 0;
    longint word_c[$];
    longint word_s[$];
    longint w_done = 0;
    longint m_z = -1;
    longint m_e = -1;
    longint jump = 0;
    longint spread_step = 0;
    longint rest = 0;
    int rho = 0;
    bit detected = 0;
    bit stopped = 0;
    int group_count[longint];
    longint group_first[longint];
    integ[-2] = omega << 16;
    integ[-1] = omega << 16;
    model.delete();
    for (longint m = 0; model.size() < rd.planned.size(); m++) begin
      longint prop = 0;
      longint delta = 0;
      longint kick = 0;
      longint base = integ[m-2] >>> 16;
      longint step;
      longint first_bit = model.size();
      // error or jump of this ADC word
      if (m == m_z) begin
        spread_step = (jump >>> 3) < STEP_MAX - base ? (jump >>> 3) : STEP_MAX - base;
        prop = spread_step;
      end else if (m_z >= 0 && m >= m_z + 2 && m_e < 0) begin
        if (m == m_z + 2) rest = jump - longint'(group_count[m_z]) * spread_step;
        kick = rest < STEP_MAX - base ? rest : STEP_MAX - base;
        rest -= kick;
        if (rest == 0) m_e = m;
      end else if (errors_at.exists(m) && !(m_z >= 0 && m > m_z && m_e < 0)) begin
        prop  = (errors_at[m] <<< 12) >>> rd.kp_acq;
        delta = (errors_at[m] <<< 20) >>> rd.ki_acq;
      end
      step = clamp(base + prop, STEP_MIN, STEP_MAX);
      integ[m] = clamp(integ[m-1] + delta, low, high);
      // bits of group m
      while (p < (8 * m + 4) * FRAC_ONE) begin
        longint n = p >>> NCO_FRAC_W;
        int f = int'((p >> (NCO_FRAC_W - 6)) & 63);
        model.push_back(p);
        y.push_back(interpolate(rd, p));
        v.push_back(cosine(f) * adc_sample(rd, n) + cosine(64 - f) * adc_sample(rd, n + 1));
        p += step;
      end
      p += kick;
      group_count[m] = model.size() - first_bit;
      group_first[m] = first_bit;
      // words completed in this ADC word: 2T detection and zero-phase start
      while (y.size() >= 8 * (w_done + 1)) begin
        longint w = w_done;
        longint c = y[8*w] - y[8*w+2] + y[8*w+4] - y[8*w+6];
        longint s_ = y[8*w+1] - y[8*w+3] + y[8*w+5] - y[8*w+7];
        longint amplitude = absolute(c) + absolute(s_);
        longint spread = 0;
        longint residue = 0;
        for (int i = 0; i < 8; i++) begin
          longint k = 8 * w + i;
          longint y0 = y[k];
          longint y1 = k >= 1 ? y[k-1] : 0;
          longint y2 = k >= 2 ? y[k-2] : 0;
          longint y3 = k >= 3 ? y[k-3] : 0;
          spread += absolute(y0 - y2);
          residue += absolute(y0 + y2 - y1 - y3);
        end
        word_c.push_back(c);
        word_s.push_back(s_);
        run = (amplitude >= 64 && 5 * amplitude >= 2 * spread && 2 * residue <= spread) ? run + 1 : 0;
        if (!detected && run >= 4) begin
          longint x_sum = 0;
          longint y_sum = 0;
          longint u;
          longint vv;
          longint a;
          longint b;
          int r;
          int q1 = 0;
          int q;
          int d;
          detected = 1;
          for (longint j = w - 3; j <= w; j++) begin
            x_sum += word_c[j];
            y_sum -= word_s[j];
          end
          if (x_sum > 0 && y_sum >= 0) begin
            r  = 0;
            u  = x_sum;
            vv = y_sum;
          end else if (x_sum <= 0 && y_sum > 0) begin
            r  = 1;
            u  = y_sum;
            vv = -x_sum;
          end else if (x_sum < 0 && y_sum <= 0) begin
            r  = 2;
            u  = -x_sum;
            vv = -y_sum;
          end else if (y_sum < 0) begin
            r  = 3;
            u  = -y_sum;
            vv = x_sum;
          end else begin
            r  = 0;
            u  = 0;
            vv = 0;
          end
          a = u < vv ? u : vv;
          b = u < vv ? vv : u;
          foreach (TAN_LIMIT[i]) if (1024 * a >= TAN_LIMIT[i] * b) q1++;
          q = (u == 0 && vv == 0) ? 0 : vv > u ? 64 - q1 : q1;
          d = (64 - q) % 64;
          jump = (longint'(d) * omega) >>> 6;
          rho = (r + (q != 0)) % 4;
          m_z = m + JUMP_LATENCY;
        end
        w_done++;
      end
      // acquisition error of group m
      if (m_e >= 0 && m >= m_e + 2 && !stopped) begin
        longint e = 0;
        bit broken = 0;
        for (longint k = group_first[m]; k < model.size(); k++) begin
          int ph = int'((k + rho) % 4);
          case (ph)
            0: begin
              e -= v[k-1];
              broken |= v[k] <= 0;
            end
            1: e += v[k];
            2: begin
              e += v[k-1];
              broken |= v[k] >= 0;
            end
            default: e -= v[k];
          endcase
        end
        if (broken) stopped = 1;
        else errors_at[m+ACQ_LATENCY] = e;
      end
    end
  endfunction

  task automatic check_model(read_c rd);
    longint model[$];
    model_loop(rd, model);
    foreach (rd.planned[k]) begin
      if (model[k] != rd.planned[k]) begin
        fail($sformatf(
             "read at %0d: bit %0d at 0x%0x, the loop model puts it at 0x%0x",
             rd.r,
             k,
             rd.planned[k],
             model[k]
             ));
        return;
      end
    end
  endtask

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // LOCK OF A LOOP READ
  localparam real LOCK_TOLERANCE = 0.02;  // bits
  localparam real LANDING_TOLERANCE = 1.0 / 128 + 1.0 / 64;  // angle step and interpolator phase
  localparam int LOCK_WORD_LIMIT = 60;  // words after the 2T detection

  int lock_words[$];
  real landing_errors[$];

  task automatic lock_report(read_c rd);
    longint last_bad = -1;
    real worst = 0.0;
    real landing;
    real drift;
    longint lock_word;
    foreach (rd.planned[k]) begin
      real e = rd.timing_error(k);
      if (e > LOCK_TOLERANCE || e < -LOCK_TOLERANCE) last_bad = k;
    end
    for (longint k = last_bad + 1; k < rd.planned.size(); k++) begin
      real e = rd.timing_error(k);
      if (e < 0) e = -e;
      if (e > worst) worst = e;
    end
    lock_word = (last_bad + 8) / 8;
    if (trace_lock) begin
      string line = "";
      for (longint k = 0; k < rd.planned.size() && k < 8 * 140; k += 8) begin
        line = {line, $sformatf(" %0d:%0.3f", k / 8, rd.timing_error(k))};
      end
      $display("trace:%s", line);
    end
    if (rd.detect_word == NEVER || rd.landing_bit == NEVER) begin
      fail($sformatf("read at %0d: no 2T detection or no jump", rd.r));
      return;
    end
    landing = rd.timing_error(rd.landing_bit);
    // The rate offset moves the phase between the estimate, centred two words
    // before the detection word, and the landing bit.
    drift   = rd.ppm * 1e-6 * (real'(rd.landing_bit) - 8.0 * real'(rd.detect_word - 1));
    if (drift < 0) drift = -drift;
    landing_errors.push_back(landing);
    lock_words.push_back(int'(lock_word));
    $display(
        "lock: ppm %0.0f start %0.3f bits: detection word %0d, landing error %0.4f bit at bit %0d, locked from word %0d (%0d after detection), worst %0.4f",
        rd.ppm, rd.start_bit, rd.detect_word, landing, rd.landing_bit, lock_word,
        lock_word - rd.detect_word, worst);
    if (landing > LANDING_TOLERANCE + drift || landing < -LANDING_TOLERANCE - drift) begin
      fail($sformatf("read at %0d: zero-phase landing error %0.4f bit", rd.r, landing));
    end
    if (lock_word - rd.detect_word > LOCK_WORD_LIMIT) begin
      fail($sformatf("read at %0d: locked only from word %0d", rd.r, lock_word));
    end
  endtask

  // CHECK OF A FINISHED READ
  task automatic check_read(read_c rd);
    longint words = 0;
    longint sector_words[$];
    longint ref_expected[$];
    longint req_expected[$];
    if (!rd.zone_error) begin
      while (rd.last_tap_cycle(8 * words + 7) <= rd.f + FLUSH_CYCLES) words++;
    end
    req_expected.push_back(rd.r + RISE_REQ_DELAY);
    foreach (rd.first_bit[s]) begin
      longint last = rd.first_bit[s] + FIELD_BITS - 1;
      longint c = rd.last_tap_cycle(last);
      if (c < rd.f) sector_words.push_back((last >> 3) + 1);
      if (c < rd.f) ref_expected.push_back(c + LAST_REF_DELAY);
      if (c + B2B_REQ_DELAY < rd.f) req_expected.push_back(c + B2B_REQ_DELAY);
    end
    for (longint w = 0; w < words; w++) begin
      word_t got;
      if (out_words.size() == 0) begin
        fail($sformatf("read at %0d: word %0d of %0d missing", rd.r, w, words));
        break;
      end
      got = out_words.pop_front();
      for (int i = 0; i < LANES; i++) begin
        longint k = 8 * w + i;
        int y = expected_bit(rd, k);
        int sample = int'($signed(got.sample[i]));
        bit g = rd.last_tap_cycle(k) < rd.f;
        if (sample != y || got.gate[i] != g) begin
          fail($sformatf(
               "read at %0d: bit %0d is %0d gate %0d, expected %0d gate %0d",
               rd.r,
               k,
               sample,
               got.gate[i],
               y,
               g
               ));
        end
      end
      if (got.read_start != (w == 0) || got.read_end != (w == words - 1) ||
          got.sector_start != (w == 0 || w inside {sector_words})) begin
        fail($sformatf(
             "read at %0d: word %0d flags start %0d sector %0d end %0d",
             rd.r,
             w,
             got.read_start,
             got.sector_start,
             got.read_end
             ));
      end
      words_checked++;
    end
    if (out_words.size() != 0) begin
      fail($sformatf("read at %0d: %0d extra words", rd.r, out_words.size()));
      out_words.delete();
    end
    if (rd.lastref_seen != ref_expected) begin
      fail($sformatf("read at %0d: last_ref at %p, expected %p", rd.r, rd.lastref_seen, ref_expected
           ));
    end
    if (rd.req_seen != req_expected) begin
      fail($sformatf(
           "read at %0d: snapshot requests at %p, expected %p", rd.r, rd.req_seen, req_expected));
    end
    sectors_checked += ref_expected.size();
    if (rd.sine) begin
      check_model(rd);
      lock_report(rd);
    end
    $display("read at %0d: omega %f phase %f fall %0d, %0d words, last_ref %p", rd.r,
             real'(rd.omega) / FRAC_ONE, real'(rd.phase) / FRAC_ONE, rd.f - rd.r, words,
             rd.lastref_seen);
  endtask

  // MONITOR AND RESPONDERS IN THE MIDDLE OF EACH CYCLE
  always @(negedge clk) begin
    bit active_expected;
    active_expected = busy;
    if (!rst_n) begin
      busy = 1'b0;
      active_expected = 1'b0;
    end else if (!busy && read_gate) begin
      busy = 1'b1;
      fallen = 1'b0;
      active_expected = 1'b1;
      cur = reads.pop_front();
      if (cur == null) fail("read gate with no scenario");
      cur.r = cycle;
      if (cur.sine) begin
        sine_read   = cur;
        sine_origin = cycle + START_DELAY;
      end
    end else if (busy) begin
      if (!fallen && !read_gate) begin
        fallen = 1'b1;
        cur.f  = cycle;
      end
      if (fallen && cycle == cur.f + FLUSH_CYCLES) begin
        automatic read_c done = cur;
        busy = 1'b0;
        fork
          begin
            repeat (20) @(negedge clk);
            check_read(done);
          end
        join_none
      end
    end
    if (rst_n && snap.active !== active_expected) fail("snap.active");

    // zone snapshot
    if (rst_n && snap.req) begin
      if (cur == null) begin
        fail("snapshot request outside a read");
      end else begin
        cur.req_seen.push_back(cycle);
        if (cycle == cur.r + RISE_REQ_DELAY ? cur.zone_error : cur.b2b_error) begin
          error_at   = cycle + 1;
          ready_from = NEVER;
        end else begin
          ready_from  = cycle + 1 + $urandom_range(SNAP_LAT - 1);
          snap_omega  = OMEGA_W'(cur.omega);
          snap_phase  = NCO_FRAC_W'(cur.phase);
          snap_kp_acq = LOOP_SHIFT_W'(cur.kp_acq);
          snap_ki_acq = LOOP_SHIFT_W'(cur.ki_acq);
        end
      end
    end

    // output words and sync results
    if (rst_n && out.valid) begin
      word_t w;
      w.sample = out.sample;
      w.gate = out.gate;
      w.read_start = out.read_start;
      w.sector_start = out.sector_start;
      w.read_end = out.read_end;
      out_words.push_back(w);
      if (cur != null) begin
        if (out.read_start) cur.words_seen = 0;
        cur.words_seen++;
        if (cur.early_found && cur.words_seen == 3) begin
          found_at  = cycle + 1;
          found_bit = 8;
        end
        if (cur.first_bit.size() < cur.sectors) begin
          longint target;
          if (cur.first_bit.size() == 0) begin
            target = cur.found_word;
          end else begin
            target = ((cur.first_bit[$] + FIELD_BITS - 1) >> 3) + 10;
          end
          if (cur.words_seen == target) begin
            found_at = cycle + 1;
            found_bit = cur.first_bit.size() == 0 ? 8 * target - 40 - $urandom_range(60) :
                cur.first_bit[$] + FIELD_BITS + 64 + $urandom_range(200);
            cur.first_bit.push_back(found_bit);
            if (cur.first_bit.size() == cur.sectors) begin
              fall_at = cur.last_tap_cycle(found_bit + FIELD_BITS - 1) + cur.fall_after_last;
            end
          end
        end
      end
    end

    // 2T detection and the end of the zero-phase jump
    if (rst_n && cur != null && cur.loop && dut.detect && cur.detect_word == NEVER) begin
      cur.detect_word = longint'(dut.detect_word);
    end
    if (rst_n && cur != null && cur.loop && dut.end_line_q[1] && cur.landing_bit == NEVER) begin
      cur.landing_bit = longint'(dut.group_first_q) + 1;
    end

    // bit positions planned by the NCO
    if (rst_n && cur != null && cur.loop && dut.nco_advance) begin
      for (int j = 0; j < int'(dut.nco_count); j++) begin
        cur.planned.push_back(
            8 * FRAC_ONE * (cycle - cur.r - START_DELAY) + longint'(dut.u_nco.lane_pos[j]));
      end
    end

    if (rst_n && lastref.last_ref) begin
      if (cur == null) fail("last_ref outside a read");
      else cur.lastref_seen.push_back(cycle);
    end
  end

  // SCENARIOS
  function automatic longint omega_of(real value);
    return longint'(value * FRAC_ONE);
  endfunction

  function automatic read_c make_read(longint omega, longint phase, int sectors,
                                      longint fall_after);
    read_c rd = new();
    rd.omega = omega;
    rd.phase = phase;
    rd.sectors = sectors;
    rd.fall_after_last = fall_after;
    rd.fall_after_start = fall_after;
    rd.low_cycles = 30;
    rd.found_word = 20 + $urandom_range(4);
    return rd;
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  // Runs one read from a gate rise in the next cycle.
  task automatic run_read(read_c rd);
    reads.push_back(rd);
    fall_at = NEVER;
    cfg.freeze_timing = !rd.loop;
    next_cycle();
    read_gate = 1'b1;
    if (rd.sectors == 0) begin
      while (rd.r == NEVER) begin
        @(negedge clk);
        #1;
      end
      fall_at = rd.r + rd.fall_after_start;
    end
    while (fall_at == NEVER) next_cycle();
    while (cycle + 1 < fall_at) next_cycle();
    next_cycle();
    read_gate = 1'b0;
    repeat (rd.low_cycles) next_cycle();
  endtask

  function automatic longint random_phase();
    return longint'($urandom_range(FRAC_ONE - 1));
  endfunction

  function automatic longint random_omega(real low);
    return omega_of(low + (1.14 - low) * real'($urandom_range(1000)) / 1000.0);
  endfunction

  // Bits whose last tap lies in ADC words 0 to w.
  function automatic longint bits_through(read_c rd, longint w);
    longint k = 0;
    while (rd.position(k) < (8 * w + 4) * FRAC_ONE) k++;
    return k;
  endfunction

  // Gate fall that makes the read's last ADC word fill no output word.
  function automatic longint quiet_end(read_c rd);
    for (longint w = 2; w < 1000; w++) begin
      longint earlier = bits_through(rd, w - 1);
      if (earlier % 8 == 0 && bits_through(rd, w) - earlier == 7) begin
        return w + START_DELAY - FLUSH_CYCLES;
      end
    end
    return NEVER;
  endfunction

  bit trace_lock = 1'b0;
  int acq_kp = 10;
  int acq_ki = 7;

  initial begin
    read_c rd;
    void'($value$plusargs("kp=%d", acq_kp));
    void'($value$plusargs("ki=%d", acq_ki));
    trace_lock = $test$plusargs("trace");
    rst_n = 1'b0;
    read_gate = 1'b0;
    repeat (4) next_cycle();
    rst_n = 1'b1;
    repeat (3) next_cycle();

    // one sector, gate held past the next sector start; a mark reported
    // before word 16 belongs to an earlier read and must be ignored
    rd = make_read(omega_of(1.005), omega_of(0.25), 1, 300);
    rd.early_found = 1'b1;
    run_read(rd);

    // back-to-back sectors, the second one answered with a zone error
    rd = make_read(omega_of(1.005 * 1.002), random_phase(), 2, 40);
    rd.b2b_error = 1'b1;
    run_read(rd);

    // gate falls in the last data bit's last-tap cycle
    run_read(make_read(omega_of(1.005 * 0.998), 0, 1, 0));

    // falls one cycle later, and in the back-to-back request cycle
    run_read(make_read(omega_of(1.14), FRAC_ONE - 1, 1, 1));
    run_read(make_read(omega_of(1.0005), random_phase(), 1, B2B_REQ_DELAY));

    // first fall that keeps the back-to-back request, close to 8/7
    run_read(make_read((8 * FRAC_ONE) / 7 - 1, random_phase(), 1, B2B_REQ_DELAY + 1));

    // bit positions on exact sample boundaries
    run_read(make_read(FRAC_ONE * 9 / 8, 0, 1, 5));

    // the last ADC word fills no word, so the word before ends the read
    for (int i = 0; i < 4; i++) begin
      rd = make_read(random_omega(1.05), random_phase(), 0, 0);
      rd.fall_after_start = quiet_end(rd);
      if (rd.fall_after_start == NEVER) fail("no quiet end found");
      run_read(rd);
    end

    // zone error
    rd = make_read(omega_of(1.005), 0, 0, 60);
    rd.zone_error = 1'b1;
    run_read(rd);

    // short reads, every other rise taken right after the flush
    foreach (SHORT_LENGTHS[i]) begin
      rd = make_read(random_omega(1.0005), random_phase(), 0, SHORT_LENGTHS[i]);
      rd.low_cycles = i % 2;
      run_read(rd);
    end
    read_gate = 1'b0;
    repeat (40) next_cycle();

    // timing loop on a clean 2T preamble from a random phase at the rate offset extremes
    for (int i = 0; i < 12; i++) begin
      static real offsets[2] = '{-2000.0, 2000.0};
      rd = make_read(omega_of(1.005), random_phase(), 0, 8 * 20 + 900);
      rd.loop = 1'b1;
      rd.sine = 1'b1;
      rd.ppm = (i < 8) ? offsets[i%2] : real'($urandom_range(4000)) - 2000.0;
      rd.start_bit = 4.0 * real'($urandom_range(1 << 20)) / real'(1 << 20);
      rd.kp_acq = acq_kp;
      rd.ki_acq = acq_ki;
      run_read(rd);
    end
    sine_read = null;
    begin
      static int  total = 0;
      static int  most = 0;
      static real widest = 0.0;
      foreach (lock_words[i]) begin
        total += lock_words[i];
        if (lock_words[i] > most) most = lock_words[i];
      end
      foreach (landing_errors[i]) begin
        automatic real e = landing_errors[i] < 0 ? -landing_errors[i] : landing_errors[i];
        if (e > widest) widest = e;
      end
      $display(
          "lock summary: %0d reads, lock word mean %0.1f, worst %0d; landing error worst %0.4f bit",
          lock_words.size(), real'(total) / lock_words.size(), most, widest);
    end

    // reset in the middle of a read, then a clean read
    reads.push_back(make_read(omega_of(1.005), 0, 0, 100));
    read_gate = 1'b1;
    repeat (60) next_cycle();
    reads.delete();
    rst_n = 1'b0;
    read_gate = 1'b0;
    repeat (3) next_cycle();
    rst_n = 1'b1;
    out_words.delete();
    cur = null;
    repeat (20) next_cycle();
    run_read(make_read(omega_of(1.005), omega_of(0.5), 0, 80));
    repeat (40) next_cycle();

    if (reads.size() != 0) fail("scenario left over");
    $display("%0d words and %0d sectors checked", words_checked, sectors_checked);
    $display("tcr_itr_tb: %0d passed, %0d failed", errors == 0, errors != 0);
    $finish;
  end

endmodule
