// Unit testbench of the servo CORDIC and the PES dividers against a plain computation.
module tcr_servo_cordic_tb;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  localparam int VEC_MAX = 2 ** (VEC_W - 1) - 1;
  localparam int VEC_MIN = -(2 ** (VEC_W - 1));
  localparam int ANGLE_MOD = 2 ** ANGLE_W;
  localparam int AMP_MAX = 2 ** AMP_W - 1;
  localparam int DELIVER_AFTER_D = RESULT_LATENCY - 1 - BURST_LAT - CORDIC_LAT;
  localparam int ATAN[CORDIC_ITER] = '{
      8192,
      4836,
      2555,
      1297,
      651,
      326,
      163,
      81,
      41,
      20,
      10,
      5,
      3,
      1,
      1,
      0
  };

  // DUTS
  logic clk = 1'b0;
  logic rst_n;

  tcr_servo_vec_if block_vec ();
  tcr_servo_vec_if burst_vec ();
  tcr_servo_vec_if cordic_out ();
  tcr_servo_vec_if pes_in ();
  tcr_servo_res_if res_bus ();

  tcr_servo_cordic u_cordic (
      .clk   (clk),
      .rst_n (rst_n),
      .block (block_vec.sink),
      .burst (burst_vec.sink),
      .result(cordic_out.result_source)
  );

  tcr_servo_pes u_pes (
      .clk   (clk),
      .rst_n (rst_n),
      .cordic(pes_in.result_sink),
      .res   (res_bus.pes)
  );

  always #5 clk = ~clk;

  // Clock numbers as seen at the falling edge, where the testbench drives and
  // samples: the clock in progress is cycle + 1.
  int cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int vectors = 0;
  int results = 0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
    errors = 0;
  endtask

  // CORDIC REFERENCE
  function automatic void cordic_ref(input int x0, input int y0, output int magnitude,
                                     output int phase);
    int x;
    int y;
    int z;
    int x_next;
    int y_next;
    if (x0 < 0) begin
      x = -x0;
      y = -y0;
      z = ANGLE_MOD / 2;
    end else begin
      x = x0;
      y = y0;
      z = 0;
    end
    for (int i = 0; i < CORDIC_ITER; i++) begin
      if (y >= 0) begin
        x_next = x + (y >>> i);
        y_next = y - (x >>> i);
        z = z + ATAN[i];
      end else begin
        x_next = x - (y >>> i);
        y_next = y + (x >>> i);
        z = z - ATAN[i];
      end
      x = x_next;
      y = y_next;
    end
    magnitude = x;
    phase = ((z % ANGLE_MOD) + ANGLE_MOD) % ANGLE_MOD;
  endfunction

  // CORDIC DRIVER AND MONITOR
  typedef struct {
    int x;
    int y;
    int tag;
    int due;
  } vec_t;

  vec_t pending[$];

  task automatic cordic_idle();
    block_vec.valid = 1'b0;
    burst_vec.valid = 1'b0;
    @(negedge clk);
  endtask

  task automatic cordic_send(int x, int y, bit from_burst, int tag);
    vec_t v;
    v.x   = x;
    v.y   = y;
    v.tag = from_burst ? tag : int'(TAG_BLOCK);
    v.due = cycle + 1 + CORDIC_LAT;
    pending.push_back(v);
    block_vec.valid = !from_burst;
    burst_vec.valid = from_burst;
    block_vec.tag = TAG_BLOCK;
    burst_vec.tag = 3'(tag);
    block_vec.x = VEC_W'(from_burst ? $urandom : x);
    block_vec.y = VEC_W'(from_burst ? $urandom : y);
    burst_vec.x = VEC_W'(from_burst ? x : $urandom);
    burst_vec.y = VEC_W'(from_burst ? y : $urandom);
    vectors++;
    @(negedge clk);
  endtask

  always @(negedge clk) begin
    if (rst_n && cordic_out.valid) begin
      vec_t v;
      int   magnitude;
      int   phase;
      if (pending.size() == 0) begin
        if (errors < 10) $display("CORDIC result without an input in clock %0d", cycle + 1);
        errors++;
      end else begin
        v = pending.pop_front();
        cordic_ref(v.x, v.y, magnitude, phase);
        if (v.due != cycle + 1 || int'(cordic_out.tag) != v.tag
            || int'(cordic_out.magnitude) != magnitude || int'(cordic_out.phase) != phase) begin
          if (errors < 10) begin
            $display(
                "CORDIC (%0d, %0d) tag %0d due %0d: clock %0d tag %0d mag %0d phase %0d, expected mag %0d phase %0d",
                v.x, v.y, v.tag, v.due, cycle + 1, cordic_out.tag, cordic_out.magnitude,
                cordic_out.phase, magnitude, phase);
          end
          errors++;
        end
      end
    end
  end

  function automatic int pick_component();
    case ($urandom_range(
        0, 5
    ))
      0: return VEC_MIN;
      1: return VEC_MAX;
      2: return $urandom_range(0, 16) - 8;
      default: return $signed(VEC_W'($urandom));
    endcase
  endfunction

  task automatic test_cordic_edges();
    int edge_x[] = '{
        0,
        0,
        1,
        -1,
        VEC_MAX,
        VEC_MIN,
        0,
        0,
        VEC_MAX,
        VEC_MIN,
        VEC_MIN,
        VEC_MAX,
        -1,
        5,
        -5,
        1000,
        -1000,
        0,
        0
    };
    int edge_y[] = '{
        0,
        1,
        0,
        0,
        0,
        0,
        VEC_MAX,
        VEC_MIN,
        VEC_MAX,
        VEC_MIN,
        VEC_MAX,
        VEC_MIN,
        -1,
        -5,
        5,
        -1000,
        1000,
        -1,
        2
    };
    for (int i = 0; i < edge_x.size(); i++) begin
      cordic_send(edge_x[i], edge_y[i], i % 2 == 1, i % BURSTS);
    end
    for (int i = 0; i < edge_x.size(); i++) begin
      cordic_send(edge_x[i], edge_y[i], 1'b0, 0);
      cordic_idle();
    end
    repeat (CORDIC_LAT + 2) cordic_idle();
    check("cordic_edges");
  endtask

  task automatic test_cordic_random(int count, int idle_pct);
    for (int i = 0; i < count; i++) begin
      if ($urandom_range(0, 99) < idle_pct) begin
        cordic_idle();
      end else begin
        cordic_send(pick_component(), pick_component(), $urandom_range(0, 1) == 1, $urandom_range(
                    0, BURSTS - 1));
      end
    end
    repeat (CORDIC_LAT + 2) cordic_idle();
    if (pending.size() != 0) begin
      $display("%0d CORDIC results missing", pending.size());
      errors++;
      pending.delete();
    end
    check($sformatf("cordic_random_%0d_idle", idle_pct));
  endtask

  // PES REFERENCE
  typedef struct {
    int a;
    int b;
    int c;
    int d;
    int n;
    int q;
    int pes_n;
    int pes_q;
    bit zero_den;
  } pes_t;

  function automatic int amplitude_of(int magnitude);
    int scaled = magnitude >>> MAG_SHIFT;
    return scaled > AMP_MAX ? AMP_MAX : scaled;
  endfunction

  function automatic int ratio(int num, int den);
    longint unsigned quotient;
    int              size;
    if (den == 0) return 0;
    size = num < 0 ? -num : num;
    quotient = (longint'(size) << PES_FRAC_W) / den;
    return num < 0 ? -int'(quotient) : int'(quotient);
  endfunction

  function automatic pes_t pes_ref(int mag[BURSTS]);
    pes_t p;
    p.a = amplitude_of(mag[0]);
    p.b = amplitude_of(mag[1]);
    p.c = amplitude_of(mag[2]);
    p.d = amplitude_of(mag[3]);
    p.n = p.a - p.b;
    p.q = p.c - p.d;
    p.pes_n = ratio(p.n, p.a + p.b);
    p.pes_q = ratio(p.q, p.c + p.d);
    p.zero_den = p.a + p.b == 0 || p.c + p.d == 0;
    return p;
  endfunction

  // PES DRIVER
  task automatic pes_clock();
    @(negedge clk);
    pes_in.valid = 1'b0;
    res_bus.wedge_valid = 1'b0;
    res_bus.deliver = 1'b0;
    res_bus.drop = 1'b0;
  endtask

  function automatic servo_wedge_t random_wedge();
    servo_wedge_t w;
    w = {$urandom, $urandom, $urandom, $urandom};
    return w;
  endfunction

  // Bursts a clock or more apart, the wedge fields a few clocks before the
  // deliver, and the deliver as late after D as in the block.
  task automatic pes_wedge(int mag[BURSTS], bit drop_mid, bit drop_at_deliver);
    servo_wedge_t  w;
    pes_t          p;
    servo_result_t expected;
    int            d_cycle;
    w = random_wedge();
    p = pes_ref(mag);
    for (int i = 0; i < BURSTS; i++) begin
      repeat ($urandom_range(0, 3)) pes_clock();
      pes_in.valid = 1'b1;
      pes_in.tag = 3'(i);
      pes_in.magnitude = CORDIC_W'(mag[i]);
      pes_in.phase = ANGLE_W'($urandom);
      if (i == BURSTS - 1) d_cycle = cycle + 1;
      pes_clock();
    end
    if (drop_mid) begin
      repeat ($urandom_range(0, PES_FRAC_W)) pes_clock();
      res_bus.drop = 1'b1;
      pes_clock();
      repeat (DELIVER_AFTER_D) begin
        if (res_bus.result_valid) begin
          $display("result after a drop");
          errors++;
        end
        pes_clock();
      end
      return;
    end
    while (cycle + 1 < d_cycle + DELIVER_AFTER_D - 3) pes_clock();
    res_bus.wedge_valid = 1'b1;
    res_bus.wedge = w;
    pes_clock();
    while (cycle + 1 < d_cycle + DELIVER_AFTER_D) pes_clock();
    res_bus.deliver = 1'b1;
    res_bus.drop = drop_at_deliver;
    pes_clock();
    if (drop_at_deliver) begin
      if (res_bus.result_valid) begin
        $display("result after a drop in the deliver clock");
        errors++;
      end
      return;
    end
    expected = '{
        found: w.found,
        coasted: w.coasted,
        lost: w.lost,
        zone_change: w.zone_change,
        restart: w.restart,
        parity_err: w.parity_err,
        wedge_mismatch: w.wedge_mismatch,
        zero_den: p.zero_den,
        mode: w.mode,
        zone: w.zone,
        track: w.track,
        wedge: w.wedge,
        rel_min: w.rel_min,
        a: AMP_W'(p.a),
        b: AMP_W'(p.b),
        c: AMP_W'(p.c),
        d: AMP_W'(p.d),
        n: DIFF_W'(p.n),
        q: DIFF_W'(p.q),
        pes_n: PES_W'(p.pes_n),
        pes_q: PES_W'(p.pes_q),
        anchor: w.anchor,
        interval: w.interval
    };
    if (!res_bus.result_valid || res_bus.result != expected) begin
      if (errors < 10) begin
        $display(
            "PES A..D %0d %0d %0d %0d: valid %0b n %0d q %0d pes %0d %0d zero %0b, expected n %0d q %0d pes %0d %0d zero %0b",
            p.a, p.b, p.c, p.d, res_bus.result_valid, $signed(res_bus.result.n),
            $signed(res_bus.result.q), $signed(res_bus.result.pes_n), $signed(res_bus.result.pes_q),
            res_bus.result.zero_den, p.n, p.q, p.pes_n, p.pes_q, p.zero_den);
      end
      errors++;
    end
    results++;
    pes_clock();
    if (res_bus.result_valid || res_bus.result != expected) begin
      $display("result not held after its clock");
      errors++;
    end
  endtask

  function automatic int mag_of(int amplitude);
    return (amplitude << MAG_SHIFT) | $urandom_range(0, 2 ** MAG_SHIFT - 1);
  endfunction

  function automatic int pick_amplitude();
    case ($urandom_range(
        0, 7
    ))
      0: return 0;
      1: return AMP_MAX;
      2: return $urandom_range(0, 20);
      3: return $urandom_range(2 ** MAG_SHIFT * AMP_MAX, 2 ** CORDIC_W - 1) >> MAG_SHIFT;
      default: return $urandom_range(0, AMP_MAX);
    endcase
  endfunction

  task automatic test_pes_edges();
    int amp[][BURSTS] = '{
        '{0, 0, 0, 0},
        '{0, 0, 100, 50},
        '{100, 50, 0, 0},
        '{1000, 0, 0, 1000},
        '{AMP_MAX, 0, 0, AMP_MAX},
        '{1, 0, 0, 1},
        '{1, 1, 7, 7},
        '{AMP_MAX, AMP_MAX, AMP_MAX, AMP_MAX - 1},
        '{AMP_MAX, 1, 1, AMP_MAX},
        '{3, 2, 2, 3},
        '{12345, 54321, 40000, 39999}
    };
    int mag[BURSTS];
    for (int i = 0; i < amp.size(); i++) begin
      for (int k = 0; k < BURSTS; k++) mag[k] = mag_of(amp[i][k]);
      pes_wedge(mag, 1'b0, 1'b0);
    end
    // saturation of the amplitude
    mag = '{2 ** CORDIC_W - 1, 2 ** (CORDIC_W - 1), 2 ** (AMP_W + MAG_SHIFT), 0};
    pes_wedge(mag, 1'b0, 1'b0);
    check("pes_edges");
  endtask

  task automatic test_pes_random(int count);
    int mag[BURSTS];
    for (int i = 0; i < count; i++) begin
      for (int k = 0; k < BURSTS; k++) begin
        mag[k] = $urandom_range(0, 3) == 0 ? $urandom_range(0, 2 ** CORDIC_W - 1) :
            mag_of(pick_amplitude() & AMP_MAX);
      end
      pes_wedge(mag, 1'b0, 1'b0);
    end
    check("pes_random");
  endtask

  task automatic test_pes_drop();
    int mag[BURSTS];
    for (int i = 0; i < 20; i++) begin
      for (int k = 0; k < BURSTS; k++) mag[k] = mag_of($urandom_range(0, AMP_MAX));
      pes_wedge(mag, i % 2 == 0, i % 2 == 1);
      for (int k = 0; k < BURSTS; k++) mag[k] = mag_of($urandom_range(0, AMP_MAX));
      pes_wedge(mag, 1'b0, 1'b0);
    end
    check("pes_drop");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    block_vec.valid = 1'b0;
    block_vec.tag = TAG_BLOCK;
    block_vec.x = '0;
    block_vec.y = '0;
    burst_vec.valid = 1'b0;
    burst_vec.tag = '0;
    burst_vec.x = '0;
    burst_vec.y = '0;
    pes_in.valid = 1'b0;
    pes_in.tag = '0;
    pes_in.magnitude = '0;
    pes_in.phase = '0;
    res_bus.wedge_valid = 1'b0;
    res_bus.wedge = '0;
    res_bus.deliver = 1'b0;
    res_bus.drop = 1'b0;
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    test_cordic_edges();
    test_cordic_random(20_000, 0);
    test_cordic_random(20_000, 30);
    test_pes_edges();
    test_pes_random(2_000);
    test_pes_drop();

    $display("servo_cordic: %0d vectors, %0d PES results", vectors, results);
    $display("servo_cordic: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "servo_cordic unit test failed");
    $finish;
  end

endmodule
