// Unit testbench of the servo sample path on clean synthetic wedges.
module tcr_servo_path_tb;
  import tcr_pkg::LANES;
  import tcr_pkg::ADC_W;
  import tcr_servo_pkg::*;

  parameter int SPC = 8;  // samples per cell

  localparam longint PHASE_MASK = (64'd1 << 36) - 1;
  localparam longint TB_MASK = (64'd1 << 40) - 1;
  localparam int PRE = 200;
  localparam int PAD = 16;
  localparam int BURST_CELLS = 32;
  localparam int GAP = 8;
  localparam int TAIL = 64;
  localparam int PULSE = 24;
  localparam logic [15:0] PATTERN = 16'hF1A4;
  localparam int QUAL_COUNT_SET = 4;
  localparam int SAM_SEARCH_SET = 128;
  localparam int WEDGES = 2;

  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [LANES*ADC_W-1:0] adc_data;

  tcr_servo_ctl_if ctl ();
  tcr_servo_det_if det ();
  tcr_servo_lane_if lanes ();
  tcr_servo_vec_if burst ();

  tcr_servo_phase u_phase (
      .clk     (clk),
      .rst_n   (rst_n),
      .adc_data(adc_data),
      .ctl     (ctl.path),
      .lanes   (lanes.phase),
      .det     (det.phase)
  );

  tcr_servo_corr u_corr (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.path),
      .lanes(lanes.corr),
      .det  (det.corr),
      .burst(burst.source)
  );

  tcr_servo_bits u_bits (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.path),
      .lanes(lanes.bits),
      .det  (det.bits)
  );

  always #5 clk = ~clk;

  // SPECIFICATION ARITHMETIC
  int cos_table  [64];
  int passed = 0;
  int failed = 0;

  function automatic int round_away(real v);
    return v >= 0.0 ? $rtoi(v + 0.5) : -$rtoi(-v + 0.5);
  endfunction

  function automatic longint sext(longint v, int bits);
    longint m;
    m = (64'd1 << bits) - 1;
    v = v & m;
    return v[bits-1] ? v - (64'sd1 <<< bits) : v;
  endfunction

  function automatic longint sat(longint v, int bits);
    longint top;
    top = (64'sd1 <<< (bits - 1)) - 1;
    if (v > top) return top;
    if (v < -top - 1) return -top - 1;
    return v;
  endfunction

  function automatic int cordic_phase(longint x0, longint y0);
    localparam int ATAN[16] = '{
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
    longint x, y, xn;
    int z;
    if (x0 < 0) begin
      x = -x0;
      y = -y0;
      z = 32768;
    end else begin
      x = x0;
      y = y0;
      z = 0;
    end
    for (int i = 0; i < 16; i++) begin
      if (y >= 0) begin
        xn = x + (y >>> i);
        y  = y - (x >>> i);
        z  = z + ATAN[i];
      end else begin
        xn = x - (y >>> i);
        y  = y + (x >>> i);
        z  = z - ATAN[i];
      end
      x = xn;
      z = z & 16'hFFFF;
    end
    return z;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s", what);
    end
  endtask

  // WRITTEN FIELD
  // Cells of one wedge and the readback: a triangular pulse of one cell at
  // every transition, centred half a sample before the cell boundary.
  int     cells                                                    [     $];
  real    amp_cell                                                 [     $];
  int     field_cells;
  int     sam_end_cell;  // cell boundary of the SAM's last mid-bit
  int     track_written                                            [WEDGES];
  int     wedge_written                                            [WEDGES];
  longint field_start                                              [WEDGES];

  function automatic void put_bit(bit b, real amp);
    cells.push_back(b ? -1 : 1);
    cells.push_back(b ? 1 : -1);
    amp_cell.push_back(amp);
    amp_cell.push_back(amp);
  endfunction

  function automatic void build_field(int track, int wedge);
    int gray;
    bit parity;
    real amp[4] = '{1.0, 0.5, 0.75, 0.25};
    cells.delete();
    amp_cell.delete();
    for (int i = 0; i < PRE / 2; i++) put_bit(i[0], 1.0);
    for (int i = 15; i >= 0; i--) put_bit(PATTERN[i], 1.0);
    sam_end_cell = cells.size() - 1;
    gray = track ^ (track >> 1);
    parity = 1'b0;
    for (int i = 19; i >= 0; i--) begin
      put_bit(gray[i], 1.0);
      parity ^= gray[i];
    end
    for (int i = 9; i >= 0; i--) begin
      put_bit(wedge[i], 1.0);
      parity ^= wedge[i];
    end
    put_bit(parity, 1.0);
    for (int i = 0; i < PAD / 2; i++) put_bit(i[0], 1.0);
    for (int b = 0; b < 4; b++) begin
      for (int i = 0; i < BURST_CELLS / 2; i++) put_bit(i[0], amp[b]);
      if (b < 3) begin
        for (int i = 0; i < GAP; i++) begin
          cells.push_back(cells[$]);
          amp_cell.push_back(0.0);
        end
      end
    end
    for (int i = 0; i < TAIL / 2; i++) put_bit(i[0], 1.0);
    field_cells = cells.size();
  endfunction

  function automatic int sample_at(longint t, longint start);
    real x;
    x = 0.0;
    for (int k = 1; k < field_cells; k++) begin
      real d;
      if (cells[k] != cells[k-1]) begin
        d = real'(t - start) - (real'(k * SPC) - 0.5);
        if (d < real'(SPC) / 2.0 && d > -real'(SPC) / 2.0) begin
          x += real'(PULSE) * amp_cell[k] * real'(cells[k]) * (1.0 - (d < 0 ? -d : d) / (real'(SPC) / 2.0));
        end
      end
    end
    return round_away(x);
  endfunction

  // REFERENCE STATE
  // One wedge at a time, sample by sample, from the specification.
  longint freq;
  longint t0;
  int     wedge_idx;
  bit     in_wedge;
  bit     searching;
  longint blk_i, blk_q, prev_i, prev_q;
  int     run_count;
  bit     grid_pending;
  longint grid_clock;
  longint delta;
  bit     grid_on;
  bit     win_open_valid;
  longint win_sum;
  longint anchor_time, anchor_pg;
  bit            anchor_seen;
  int            bit_count;
  logic   [15:0] history;
  bit            sam_found_ref;
  longint        sam_clock;
  longint sam_anchor_ref, sam_phase_ref;
  int            gray_bits;
  logic   [30:0] gray_field;
  int            gray_rel_min;
  longint        gray_end_clock;
  bit            ref_on;
  longint        ref_clock;
  longint        p_ref;
  longint bacc_i, bacc_q;
  int     burst_idx;
  bit     burst_in_prev;
  longint burst_a_first;
  longint field_end_clock;
  longint coast_sample_ref;
  longint coast_phase_ref;
  longint pred_anchor_ref;

  // expected events by clock
  longint exp_block        [longint] [3];  // qualified, vec i, vec q
  longint exp_sam          [longint] [2];
  longint exp_burst        [longint] [3];  // tag, x, y
  bit     exp_field        [longint];
  int     gray_seen;
  longint gray_clock;

  function automatic longint phase_of(longint t);
    return ((t - t0) * freq) & PHASE_MASK;
  endfunction

  function automatic void ref_sample(longint t, int x, longint clock);
    longint p, pn, r, rp, rn, w, wn;
    int a, blk, blkn;
    bit inw, inw_prev, inw_next, bin, bin_next;
    p  = phase_of(t);
    pn = phase_of(t + 1);
    a  = int'((p >> 20) & 63);

    // blocks
    blk_i += x * cos_table[a];
    blk_q += x * cos_table[(a+48)%64];
    blk  = int'(p >> 28);
    blkn = int'(pn >> 28);
    if (blk != blkn) begin
      longint mx, mn, est, e16, level, vi, vq;
      bit q;
      mx = blk_i < 0 ? -blk_i : blk_i;
      mn = blk_q < 0 ? -blk_q : blk_q;
      if (mn > mx) begin
        longint tmp = mx;
        mx = mn;
        mn = tmp;
      end
      est = mx + (mn >> 1);
      e16 = (est >> 6) > 65535 ? 65535 : est >> 6;
      level = (e16 * (freq >> 6)) >> 12;
      q = level >= ctl.cfg.qual_thr;
      vi = sat((prev_i + blk_i) >>> 4, 20);
      vq = sat((prev_q + blk_q) >>> 4, 20);
      exp_block[clock+BLOCK_LAT] = '{longint'(q), vi, vq};
      if (!grid_pending && !grid_on) begin
        run_count = q ? run_count + 1 : 0;
        if (run_count >= QUAL_COUNT_SET) begin
          grid_pending = 1'b1;
          grid_clock = clock + GRID_LATENCY;
          delta = (longint'(cordic_phase(vi, vq)) << 10) & ((64'd1 << 26) - 1);
        end
      end
      prev_i = blk_i;
      prev_q = blk_q;
      blk_i  = 0;
      blk_q  = 0;
    end

    // bits
    if (grid_on) begin
      r = (p - delta + (64'd1 << 23)) & ((64'd1 << 25) - 1);
      rp = (phase_of(t - 1) - delta + (64'd1 << 23)) & ((64'd1 << 25) - 1);
      rn = (pn - delta + (64'd1 << 23)) & ((64'd1 << 25) - 1);
      inw = r < (64'd1 << 24);
      inw_prev = rp < (64'd1 << 24);
      inw_next = rn < (64'd1 << 24);
      if (inw && !inw_prev) begin
        win_open_valid = t >= 8 * grid_clock;
        win_sum = 0;
        anchor_seen = 1'b0;
      end
      if (inw) begin
        win_sum += x;
        if (!anchor_seen && r >= (64'd1 << 23)) begin
          anchor_seen = 1'b1;
          anchor_time = t;
          anchor_pg   = (p - r + (64'd1 << 23)) & PHASE_MASK;
        end
      end
      if (inw && !inw_next && win_open_valid) begin
        bit b;
        int rel;
        b = win_sum > 0;
        rel = win_sum < 0 ? -win_sum : win_sum;
        rel = rel > 255 ? 255 : rel;
        win_open_valid = 1'b0;
        bit_count++;
        history = {history[14:0], b};
        if (sam_found_ref && gray_bits < 31) begin
          gray_field[30-gray_bits] = b;
          gray_rel_min = (gray_bits == 0 || rel < gray_rel_min) ? rel : gray_rel_min;
          gray_bits++;
          if (gray_bits == 31) gray_end_clock = clock;
        end
        if (!sam_found_ref && bit_count >= 16 && $countones(
                history ^ PATTERN
            ) <= 1 && (searching ? bit_count <= 15 + SAM_SEARCH_SET : (sext(
                anchor_time - pred_anchor_ref, 40
            ) <= 64 && sext(
                anchor_time - pred_anchor_ref, 40
            ) >= -64))) begin
          sam_found_ref = 1'b1;
          sam_clock = clock;
          sam_anchor_ref = anchor_time;
          sam_phase_ref = anchor_pg;
          exp_sam[clock+SAM_DET_LAT] = '{anchor_time, anchor_pg};
          ref_clock = clock + SAM_DET_LAT + 1;
        end
      end
    end

    // bursts
    if (ref_on) begin
      int bu, lo, hi;
      bu = BURST_CELLS;
      w  = sext(p - p_ref, 36);
      wn = sext(pn - p_ref, 36);
      if (burst_idx < 4) begin
        lo = 63 + PAD + burst_idx * (bu + GAP) + 2;
        hi = 63 + PAD + burst_idx * (bu + GAP) + bu - 2;
        inw = (w >>> 24) >= lo && (w >>> 24) < hi;
        inw_next = (wn >>> 24) >= lo && (wn >>> 24) < hi;
        if (inw) begin
          if (burst_idx == 0 && burst_a_first < 0) burst_a_first = t;
          bacc_i += x * cos_table[a];
          bacc_q += x * cos_table[(a+48)%64];
        end
        if (inw && !inw_next) begin
          exp_burst[clock+BURST_LAT] = '{
              longint'(burst_idx),
              sat(bacc_i >>> 6, 20),
              sat(bacc_q >>> 6, 20)
          };
          if (burst_idx == 3) begin
            exp_field[clock] = 1'b1;
            field_end_clock  = clock;
          end
          bacc_i = 0;
          bacc_q = 0;
          burst_idx++;
        end
      end
    end

    if (t == coast_sample_ref) coast_phase_ref = p;
  endfunction

  // STIMULUS AND CHECKS
  longint cyc = 0;
  longint rise_clock = 64'sd1 <<< 50;
  bit     done_all = 1'b0;

  always @(posedge clk) cyc <= cyc + 1;

  function automatic void start_wedge(int idx, longint rise);
    wedge_idx = idx;
    rise_clock = rise;
    t0 = 8 * rise;
    searching = idx == 0;
    blk_i = 0;
    blk_q = 0;
    prev_i = 0;
    prev_q = 0;
    run_count = 0;
    grid_pending = 1'b0;
    grid_on = 1'b0;
    win_open_valid = 1'b0;
    anchor_seen = 1'b0;
    bit_count = 0;
    history = '0;
    sam_found_ref = 1'b0;
    sam_clock = -1;
    gray_bits = 0;
    gray_end_clock = -1;
    ref_on = 1'b0;
    ref_clock = -1;
    bacc_i = 0;
    bacc_q = 0;
    burst_idx = 0;
    burst_a_first = -1;
    field_end_clock = -1;
    gray_seen = 0;
    gray_clock = -1;
    coast_sample_ref = field_start[idx] + 777;
    coast_phase_ref = -1;
  endfunction

  initial begin
    for (int a = 0; a < 64; a++)
    cos_table[a] = round_away(127.0 * $cos(2.0 * 3.14159265358979 * a / 64.0));
    check(cos_table[0] == 127 && cos_table[5] == 112 && cos_table[15] == 12 && cos_table[16] == 0,
          "cosine table differs from the listed values");
    freq = (64'd1 << 24) / SPC;

    ctl.rise_next = 1'b0;
    ctl.freq_next = '0;
    // one zone in this bench, so F is the same in every clock
    ctl.freq_early = 24'(freq);
    ctl.cfg = '0;
    ctl.cfg.pad = 8'(PAD);
    ctl.cfg.burst = 8'(BURST_CELLS);
    ctl.cfg.gap = 8'(GAP);
    ctl.cfg.sam_pattern = PATTERN;
    ctl.cfg.qual_thr = 16'd4000;
    ctl.cfg.qual_count = 4'(QUAL_COUNT_SET);
    ctl.cfg.sam_errors = 2'd1;
    ctl.cfg.sam_search = 8'(SAM_SEARCH_SET);
    ctl.cfg.sam_tol = 12'd64;
    ctl.cfg.freq = 24'(freq);
    ctl.timebase = '0;
    ctl.run = 1'b0;
    ctl.search = 1'b0;
    ctl.grid_set = 1'b0;
    ctl.grid_delta = '0;
    ctl.grid_drop = 1'b0;
    ctl.pred_anchor = '0;
    ctl.sam_disarm = 1'b0;
    ctl.coast_sample = '0;
    ctl.ref_set = 1'b0;
    ctl.ref_phase = '0;
    adc_data = '0;

    track_written[0] = 20'h5A3C1;
    wedge_written[0] = 10'd77;
    track_written[1] = 20'h0F00F;
    wedge_written[1] = 10'd78;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

  // One wedge after the other: the gate rises some cells before the field,
  // and the second wedge runs in TRACK with its prediction 40 samples off.
  longint next_rise = 30;
  longint fall_clock = -1;

  always @(negedge clk) begin
    if (rst_n && !done_all) begin
      // outputs of this clock
      check(det.block_done == exp_block.exists(cyc), $sformatf("block_done in clock %0d", cyc));
      if (det.block_done && exp_block.exists(cyc)) begin
        check(
            det.block_qualified == exp_block[cyc][0][0] && det.block_vec_i == exp_block[cyc][1]
              && det.block_vec_q == exp_block[cyc][2],
            $sformatf(
            "block in clock %0d: %0d %0d %0d, expected %0d %0d %0d",
            cyc,
            det.block_qualified,
            det.block_vec_i,
            det.block_vec_q,
            exp_block[cyc][0],
            exp_block[cyc][1],
            exp_block[cyc][2]
            ));
      end
      check(det.sam_found == exp_sam.exists(cyc), $sformatf("sam_found in clock %0d", cyc));
      if (det.sam_found && exp_sam.exists(cyc)) begin
        check(det.sam_anchor == 40'(exp_sam[cyc][0]) && det.sam_phase == 36'(exp_sam[cyc][1]),
              $sformatf(
              "SAM anchor %0d phase %0h, expected %0d %0h",
              det.sam_anchor,
              det.sam_phase,
              exp_sam[cyc][0],
              exp_sam[cyc][1]
              ));
        check(
            longint'(det.sam_anchor) - field_start[wedge_idx] - longint'(sam_end_cell * SPC) <= SPC / 2 + 1
              && longint'(det.sam_anchor) - field_start[wedge_idx] - longint'(sam_end_cell * SPC) >= -SPC / 2,
            "SAM anchor not at the written SAM's last mid-bit");
      end
      check(!det.search_end, $sformatf("search_end in clock %0d", cyc));
      check(burst.valid == exp_burst.exists(cyc), $sformatf("burst valid in clock %0d", cyc));
      if (burst.valid && exp_burst.exists(cyc)) begin
        check(
            longint'(burst.tag) == exp_burst[cyc][0] && longint'(burst.x) == exp_burst[cyc][1]
              && longint'(burst.y) == exp_burst[cyc][2],
            $sformatf(
            "burst in clock %0d: tag %0d (%0d, %0d), expected %0d (%0d, %0d)",
            cyc,
            burst.tag,
            burst.x,
            burst.y,
            exp_burst[cyc][0],
            exp_burst[cyc][1],
            exp_burst[cyc][2]
            ));
      end
      if (det.gray_done) begin
        gray_seen++;
        gray_clock = cyc;
        check(gray_bits == 31 && cyc > gray_end_clock, "gray_done before the 31st Gray bit");
        check(
            det.gray_track == 20'(track_written[wedge_idx])
              && det.gray_wedge == 10'(wedge_written[wedge_idx]) && det.gray_parity_ok,
            $sformatf(
            "Gray field %h %0d %0d, written %h %0d",
            det.gray_track,
            det.gray_wedge,
            det.gray_parity_ok,
            track_written[wedge_idx],
            wedge_written[wedge_idx]
            ));
        check(det.gray_rel_min == 8'(gray_rel_min), $sformatf(
              "Gray rel_min %0d, expected %0d", det.gray_rel_min, gray_rel_min));
      end

      // controls of this clock
      ctl.rise_next = 1'b0;
      ctl.grid_set  = 1'b0;
      ctl.ref_set   = 1'b0;
      ctl.timebase  = 40'(8 * cyc);
      if (cyc == next_rise - 1) begin
        int idx;
        idx = fall_clock < 0 ? 0 : 1;
        field_start[idx] = 8 * next_rise + 40 * SPC + 3;
        build_field(track_written[idx], wedge_written[idx]);
        start_wedge(idx, next_rise);
        ctl.rise_next = 1'b1;
        ctl.freq_next = 24'(freq);
        pred_anchor_ref = field_start[idx] + sam_end_cell * SPC + 40;
        ctl.pred_anchor = 40'(pred_anchor_ref);
        ctl.coast_sample = 40'(coast_sample_ref);
      end
      if (cyc >= rise_clock && fall_clock < rise_clock) begin
        in_wedge = 1'b1;
        ctl.run = 1'b1;
        ctl.search = searching && !(sam_found_ref && cyc > sam_clock + SAM_LATENCY);
        if (grid_pending && cyc == grid_clock) begin
          grid_pending = 1'b0;
          grid_on = 1'b1;
          ctl.grid_set = 1'b1;
          ctl.grid_delta = 26'(delta);
        end
        if (cyc == ref_clock) begin
          ref_on = 1'b1;
          p_ref = sam_phase_ref;
          ctl.ref_set = 1'b1;
          ctl.ref_phase = 36'(sam_phase_ref);
        end
        for (int l = 0; l < LANES; l++) begin
          int x;
          x = sample_at(8 * cyc + l, field_start[wedge_idx]);
          adc_data[l*ADC_W+:ADC_W] = ADC_W'(x);
          ref_sample(8 * cyc + l, x, cyc);
        end
        // The field end shares the clock of its samples, so it is checked
        // once they have passed through the reference.
        check(det.field_end == exp_field.exists(cyc), $sformatf("field_end in clock %0d", cyc));
        if (field_end_clock >= 0 && cyc == field_end_clock + 1) begin
          fall_clock = cyc;
          ctl.run = 1'b0;
        end
      end else begin
        ctl.run = 1'b0;
        for (int l = 0; l < LANES; l++) adc_data[l*ADC_W+:ADC_W] = ADC_W'($urandom_range(0, 6) - 3);
      end

      // wedge end
      if (fall_clock >= 0 && cyc == fall_clock + 12 && in_wedge) begin
        in_wedge = 1'b0;
        check(sam_found_ref, "reference model found no SAM");
        check(gray_seen == 1, $sformatf("%0d gray_done pulses", gray_seen));
        check(gray_clock >= 0 && gray_clock < burst_a_first / 8, "gray_done not before burst A");
        check(burst_idx == 4, "reference model closed fewer than four bursts");
        check(det.coast_phase == 36'(coast_phase_ref), $sformatf(
              "coast phase %h, expected %h", det.coast_phase, coast_phase_ref));
        if (wedge_idx + 1 < WEDGES) begin
          next_rise = cyc + 20;
        end else begin
          done_all = 1'b1;
          $display("servo_path: %0d passed, %0d failed", passed, failed);
          if (failed != 0) $fatal(1, "servo_path unit test failed");
          $finish;
        end
      end
      if (cyc > 200000) $fatal(1, "servo_path: timeout");
    end
  end

endmodule
