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
    longint      r;
    longint      f;
    longint      omega;
    longint      phase;
    bit          zone_error;
    int          sectors;  // sectors found under this gate
    longint      fall_after_last;  // fall cycle less the last sector's last-tap cycle
    longint      fall_after_start;  // used when no sector is found
    int          low_cycles;  // gate low time before the next rise
    bit          b2b_error;  // answer back-to-back requests with a zone error
    int          found_word;  // output word after which the first mark is reported
    bit          early_found;  // report a stale mark after word 3
    int          words_seen;

    cycle_list_t req_seen;
    cycle_list_t lastref_seen;
    cycle_list_t first_bit;  // bit indices, not cycles

    function new();
      r = NEVER;
      f = NEVER;
    endfunction

    function longint position(longint k);
      return phase + k * omega;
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
  tcr_sample_if out ();
  tcr_lastref_if lastref ();

  tcr_itr dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_data (adc_data),
      .read_gate(read_gate),
      .snap     (snap.requester),
      .syncpos  (syncpos.sink),
      .out      (out.source),
      .lastref  (lastref.source)
  );

  always #5 clk = ~clk;

  adc_word_t                  adc_hist            [longint];
  read_c                      reads               [$];

  longint                     cycle = 0;
  read_c                      cur;
  bit                         busy = 1'b0;
  bit                         fallen;
  longint                     ready_from = NEVER;
  longint                     error_at = NEVER;
  logic      [   OMEGA_W-1:0] snap_omega;
  logic      [NCO_FRAC_W-1:0] snap_phase;
  longint                     found_at = NEVER;
  longint                     found_bit;
  longint                     fall_at = NEVER;
  int                         errors = 0;
  int                         words_checked = 0;
  int                         sectors_checked = 0;

  typedef struct {
    word_sample_t sample;
    word_gate_t           gate;
    logic                 read_start;
    logic                 sector_start;
    logic                 read_end;
  } word_t;

  word_t out_words[$];

  always @(posedge clk) cycle <= cycle + 1;

  // STIMULUS AT THE START OF EACH CYCLE
  always @(posedge clk) begin
    #1;
    for (int i = 0; i < LANES; i++) begin
      adc_data[i*ADC_W+:ADC_W] = ADC_W'($urandom);
    end
    adc_hist[cycle] = adc_data;
    snap.ready = (ready_from != NEVER) && (cycle >= ready_from);
    snap.error = cycle == error_at;
    snap.data = '0;
    snap.data[F_OMEGA+:OMEGA_W] = snap_omega;
    snap.data[F_START_PHASE+:NCO_FRAC_W] = snap_phase;
    syncpos.found = cycle == found_at;
    syncpos.first_bit = BIT_IDX_W'(found_bit);
  end

  // REFERENCE INTERPOLATION
  function automatic int adc_sample(read_c rd, longint m);
    adc_word_t word = adc_hist[rd.r+START_DELAY+(m>>>3)];
    return int'($signed(word[int'(m&7)*ADC_W+:ADC_W]));
  endfunction

  function automatic int expected_bit(read_c rd, longint k);
    longint p = rd.position(k);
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

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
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
      sector_words.push_back((last >> 3) + 1);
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
          ready_from = cycle + 1 + $urandom_range(SNAP_LAT - 1);
          snap_omega = OMEGA_W'(cur.omega);
          snap_phase = NCO_FRAC_W'(cur.phase);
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

  initial begin
    read_c rd;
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
