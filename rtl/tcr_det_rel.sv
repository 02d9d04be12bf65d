// Max-Log reliability of the detector's decisions, in the stages after the mux chain.
module tcr_det_rel
  import tcr_pkg::*;
#(
    parameter  int unsigned ENTRY_W = FILT_W + 1,
    localparam int unsigned CASES   = 2
) (
    input logic clk,
    input logic rst_n,
    // word leaving the mux chain
    input logic word_valid,
    input logic word_ready,
    input logic word_read_start,
    input logic word_sector_start,
    input logic word_read_end,
    input logic [LANES-1:0] word_gate,
    input logic [LANES-1:0][TENT_W-1:0] word_tent,
    input logic [LANES-1:0] decision,
    input logic [$clog2(HYPS)-1:0] prior,  // decisions ahead of lane 0
    input logic [LANES-1:0][FILTERS-1:0][FILT_W-1:0] filter,
    input logic [LANES-1:0][HYPS/2-1:0] sensitive,
    // sector fields, which change only while no ready word is in these stages
    input logic [HYPS-1:0][BOUNDARIES-1:0][ENTRY_W-1:0] threshold,
    input logic [CASES-1:0][DTAB_W-1:0] dtab,
    input logic [LANES-1:0][BOUNDARIES-1:0][REL_SCALE_W-1:0] rel_scale,  // a copy for each lane
    input logic [REL_SHIFT_W-1:0] rel_shift,
    tcr_det_if.source out
);

  localparam int unsigned SPAN = $clog2(HYPS);
  localparam int unsigned MARGIN_W = ENTRY_W + 1;
  localparam int unsigned MAGNITUDE_W = ENTRY_W;  // at most 2^(ENTRY_W-1)
  localparam int unsigned FACTOR_W = MAGNITUDE_W - 1;
  localparam int unsigned SCALED_W = FACTOR_W + REL_SCALE_W;
  localparam int unsigned SCALE_HALF = REL_SCALE_W / 2;
  localparam int unsigned HALF_W = FACTOR_W + SCALE_HALF;  // product with half the scale
  localparam int unsigned FINE_W = SCALED_W - DET_COEF_FRAC;  // product without its fraction
  localparam int unsigned LEVELS = $clog2(LANES);
  localparam logic [REL_W-1:0] REL_MAX = '1;
  localparam int unsigned THERMO_W = (1 << REL_W) - 1;

  typedef logic [THERMO_W-1:0] thermo_t;  // bit j set for a reliability above j

  function automatic thermo_t to_thermo(input logic [REL_W-1:0] value);
    for (int j = 0; j < THERMO_W; j++) begin
      to_thermo[j] = value > REL_W'(j);
    end
  endfunction

  function automatic logic [REL_W-1:0] from_thermo(input thermo_t code);
    from_thermo = code[THERMO_W-1] ? REL_MAX : '0;
    for (int v = 1; v < THERMO_W; v++) begin
      if (code[v-1] && !code[v]) begin
        from_thermo = from_thermo | REL_W'(v);
      end
    end
  endfunction

  // HYPOTHESIS
  // Each lane's hypothesis is rebuilt from the decisions, as the mux chain formed it, and
  // registered once for every boundary. The copies split the fan-out of the threshold selects,
  // and the keep attribute stops synthesis from joining them again.
  logic [LANES-1:0][SPAN-1:0] word_hypothesis;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 1; i <= SPAN; i++) begin
        if (lane >= i) begin
          word_hypothesis[lane][i-1] = word_ready && decision[lane-i];
        end else begin
          word_hypothesis[lane][i-1] = prior[SPAN+lane-i];
        end
      end
    end
  end

  logic                                         r1_valid;
  logic                                         r1_ready;
  logic                                         r1_read_start;
  logic                                         r1_sector_start;
  logic                                         r1_read_end;
  logic [LANES-1:0]                             r1_gate;
  logic [LANES-1:0][    TENT_W-1:0]             r1_tent;
  logic [LANES-1:0]                             r1_nrz;
  (* keep *)logic [LANES-1:0][BOUNDARIES-1:0][  SPAN-1:0] r1_hypothesis;
  logic [LANES-1:0][   FILTERS-1:0][FILT_W-1:0] r1_filter;
  logic [LANES-1:0][    HYPS/2-1:0]             r1_sensitive;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid        <= 1'b0;
      r1_ready        <= 1'b0;
      r1_read_start   <= 1'b0;
      r1_sector_start <= 1'b0;
      r1_read_end     <= 1'b0;
      r1_gate         <= '0;
    end else begin
      r1_valid        <= word_valid;
      r1_ready        <= word_ready;
      r1_read_start   <= word_read_start;
      r1_sector_start <= word_sector_start;
      r1_read_end     <= word_read_end;
      r1_gate         <= word_gate;
    end
  end

  always_ff @(posedge clk) begin
    r1_tent <= word_tent;
    r1_nrz  <= word_ready ? decision : '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int b = 0; b < BOUNDARIES; b++) begin
        r1_hypothesis[lane][b] <= word_hypothesis[lane];
      end
    end
    r1_filter    <= filter;
    r1_sensitive <= sensitive;
  end

  // BOUNDARY MARGINS
  logic        [    SPAN-1:0]                                  hypothesis[LANES];
  logic signed [MARGIN_W-1:0]                                  excess    [LANES] [BOUNDARIES];
  logic signed [MARGIN_W-1:0]                                  shortfall [LANES] [BOUNDARIES];
  logic        [   LANES-1:0][BOUNDARIES-1:0]                  above;
  logic        [   LANES-1:0][BOUNDARIES-1:0][MAGNITUDE_W-1:0] magnitude;
  logic        [   LANES-1:0]                                  limited;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      hypothesis[lane] = r1_hypothesis[lane][0];

      for (int b = 0; b < BOUNDARIES; b++) begin
        excess[lane][b] = MARGIN_W'($signed(r1_filter[lane][boundary_filter(b)])) -
            MARGIN_W'($signed(threshold[r1_hypothesis[lane][b]][b]));
        shortfall[lane][b] = MARGIN_W'($signed(threshold[r1_hypothesis[lane][b]][b])) -
            MARGIN_W'($signed(r1_filter[lane][boundary_filter(b)]));
        above[lane][b] = !excess[lane][b][MARGIN_W-1];
        magnitude[lane][b] = above[lane][b] ? MAGNITUDE_W'(excess[lane][b])
                                            : MAGNITUDE_W'(shortfall[lane][b]);
      end

      limited[lane] = r1_sensitive[lane][hypothesis[lane][SPAN-1:1]];
    end
  end

  logic                                              r2_valid;
  logic                                              r2_ready;
  logic                                              r2_read_start;
  logic                                              r2_sector_start;
  logic                                              r2_read_end;
  logic [LANES-1:0]                                  r2_gate;
  logic [LANES-1:0][    TENT_W-1:0]                  r2_tent;
  logic [LANES-1:0]                                  r2_nrz;
  logic [LANES-1:0]                                  r2_case;
  logic [LANES-1:0][BOUNDARIES-1:0]                  r2_above;
  logic [LANES-1:0][BOUNDARIES-1:0][MAGNITUDE_W-1:0] r2_magnitude;
  logic [LANES-1:0]                                  r2_limited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2_valid        <= 1'b0;
      r2_ready        <= 1'b0;
      r2_read_start   <= 1'b0;
      r2_sector_start <= 1'b0;
      r2_read_end     <= 1'b0;
      r2_gate         <= '0;
    end else begin
      r2_valid        <= r1_valid;
      r2_ready        <= r1_ready;
      r2_read_start   <= r1_read_start;
      r2_sector_start <= r1_sector_start;
      r2_read_end     <= r1_read_end;
      r2_gate         <= r1_gate;
    end
  end

  always_ff @(posedge clk) begin
    r2_tent      <= r1_tent;
    r2_nrz       <= r1_nrz;
    r2_above     <= above;
    r2_magnitude <= magnitude;
    r2_limited   <= limited;
    for (int lane = 0; lane < LANES; lane++) begin
      r2_case[lane] <= hypothesis[lane][0];
    end
  end

  // PARTIAL PRODUCTS
  // The magnitude is multiplied by each half of the scale here and the halves are added in the
  // next stage, because the whole product with the shift and saturation missed the clock.
  // A magnitude with its top bit set is exactly 2^(ENTRY_W-1), the largest the fields allow.
  // It takes a shift instead of the multiplier, so the multiplier stays FACTOR_W bits wide.
  logic [LANES-1:0][BOUNDARIES-1:0]             bounding;
  logic [LANES-1:0][BOUNDARIES-1:0][HALF_W-1:0] low_part;
  logic [LANES-1:0][BOUNDARIES-1:0][HALF_W-1:0] high_part;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int b = 0; b < BOUNDARIES; b++) begin
        bounding[lane][b] = dtab[r2_case[lane]][r2_above[lane]]
            != dtab[r2_case[lane]][r2_above[lane]^BOUNDARIES'(1<<b)];

        if (r2_magnitude[lane][b][FACTOR_W]) begin
          low_part[lane][b]  = '0;
          high_part[lane][b] = HALF_W'(rel_scale[lane][b]) << (FACTOR_W - SCALE_HALF);
        end else begin
          low_part[lane][b] = HALF_W'(r2_magnitude[lane][b][FACTOR_W-1:0]) *
              HALF_W'(rel_scale[lane][b][SCALE_HALF-1:0]);
          high_part[lane][b] = HALF_W'(r2_magnitude[lane][b][FACTOR_W-1:0]) *
              HALF_W'(rel_scale[lane][b][REL_SCALE_W-1:SCALE_HALF]);
        end
      end
    end
  end

  logic                                         rp_valid;
  logic                                         rp_ready;
  logic                                         rp_read_start;
  logic                                         rp_sector_start;
  logic                                         rp_read_end;
  logic [LANES-1:0]                             rp_gate;
  logic [LANES-1:0][    TENT_W-1:0]             rp_tent;
  logic [LANES-1:0]                             rp_nrz;
  logic [LANES-1:0][BOUNDARIES-1:0]             rp_bounding;
  logic [LANES-1:0][BOUNDARIES-1:0][HALF_W-1:0] rp_low;
  logic [LANES-1:0][BOUNDARIES-1:0][HALF_W-1:0] rp_high;
  logic [LANES-1:0]                             rp_limited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rp_valid        <= 1'b0;
      rp_ready        <= 1'b0;
      rp_read_start   <= 1'b0;
      rp_sector_start <= 1'b0;
      rp_read_end     <= 1'b0;
      rp_gate         <= '0;
    end else begin
      rp_valid        <= r2_valid;
      rp_ready        <= r2_ready;
      rp_read_start   <= r2_read_start;
      rp_sector_start <= r2_sector_start;
      rp_read_end     <= r2_read_end;
      rp_gate         <= r2_gate;
    end
  end

  always_ff @(posedge clk) begin
    rp_tent     <= r2_tent;
    rp_nrz      <= r2_nrz;
    rp_bounding <= bounding;
    rp_low      <= low_part;
    rp_high     <= high_part;
    rp_limited  <= r2_limited;
  end

  // SCALED MARGINS
  logic [  FINE_W-1:0]                            overflow_mask;
  logic [SCALED_W-1:0]                            product       [LANES][BOUNDARIES];
  logic [  FINE_W-1:0]                            whole         [LANES][BOUNDARIES];
  logic [  FINE_W-1:0]                            scaled        [LANES][BOUNDARIES];
  logic [   LANES-1:0][BOUNDARIES-1:0][REL_W-1:0] measure;

  // Saturation is found from a mask of the bits that reach 16 or more after the shift, beside
  // the shifter rather than behind it.
  assign overflow_mask = (FINE_W'('1) << REL_W) << rel_shift;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int b = 0; b < BOUNDARIES; b++) begin
        product[lane][b] = SCALED_W'(rp_low[lane][b]) + (SCALED_W'(rp_high[lane][b]) << SCALE_HALF);
        whole[lane][b] = FINE_W'(product[lane][b] >> DET_COEF_FRAC);
        scaled[lane][b] = whole[lane][b] >> rel_shift;
        if ((whole[lane][b] & overflow_mask) != '0) begin
          measure[lane][b] = REL_MAX;
        end else begin
          measure[lane][b] = scaled[lane][b][REL_W-1:0];
        end
      end
    end
  end

  logic                                        r3_valid;
  logic                                        r3_ready;
  logic                                        r3_read_start;
  logic                                        r3_sector_start;
  logic                                        r3_read_end;
  logic [LANES-1:0]                            r3_gate;
  logic [LANES-1:0][    TENT_W-1:0]            r3_tent;
  logic [LANES-1:0]                            r3_nrz;
  logic [LANES-1:0][BOUNDARIES-1:0]            r3_bounding;
  logic [LANES-1:0][BOUNDARIES-1:0][REL_W-1:0] r3_measure;
  logic [LANES-1:0]                            r3_limited;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r3_valid        <= 1'b0;
      r3_ready        <= 1'b0;
      r3_read_start   <= 1'b0;
      r3_sector_start <= 1'b0;
      r3_read_end     <= 1'b0;
      r3_gate         <= '0;
    end else begin
      r3_valid        <= rp_valid;
      r3_ready        <= rp_ready;
      r3_read_start   <= rp_read_start;
      r3_sector_start <= rp_sector_start;
      r3_read_end     <= rp_read_end;
      r3_gate         <= rp_gate;
    end
  end

  always_ff @(posedge clk) begin
    r3_tent     <= rp_tent;
    r3_nrz      <= rp_nrz;
    r3_bounding <= rp_bounding;
    r3_measure  <= measure;
    r3_limited  <= rp_limited;
  end

  // SMALLEST BOUNDING MARGIN
  // Reliabilities are taken as thermometer codes here, so every minimum below, the loop through
  // the previous word's last lane included, is a bitwise AND rather than a compare and a mux.
  thermo_t [LANES-1:0][BOUNDARIES-1:0] masked;
  thermo_t [LANES-1:0]                 unlimited_thermo;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      unlimited_thermo[lane] = '1;
      for (int b = 0; b < BOUNDARIES; b++) begin
        masked[lane][b] = r3_bounding[lane][b] ? to_thermo(r3_measure[lane][b]) : '1;
        unlimited_thermo[lane] = unlimited_thermo[lane] & masked[lane][b];
      end
    end
  end

  // ERROR-PROPAGATION LIMIT
  // A segmented prefix minimum: run_thermo is the smallest unlimited value back to the nearest lane
  // that is not limited, and run_open says the run reaches past lane 0 into the previous word.
  // Only the last lane's result loops back, through one AND.
  thermo_t                        run_thermo  [LEVELS+1][LANES];
  logic                           run_open    [LEVELS+1][LANES];
  thermo_t                        last_thermo;
  thermo_t [LANES-1:0]            rel_thermo;
  logic    [LANES-1:0][REL_W-1:0] rel;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      run_thermo[0][lane] = unlimited_thermo[lane];
      run_open[0][lane]   = r3_limited[lane];
    end

    for (int level = 0; level < LEVELS; level++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane >= (1 << level) && run_open[level][lane]) begin
          run_thermo[level+1][lane] = run_thermo[level][lane] & run_thermo[level][lane-(1<<level)];
          run_open[level+1][lane]   = run_open[level][lane-(1<<level)];
        end else begin
          run_thermo[level+1][lane] = run_thermo[level][lane];
          run_open[level+1][lane]   = run_open[level][lane];
        end
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      if (run_open[LEVELS][lane]) begin
        rel_thermo[lane] = run_thermo[LEVELS][lane] & last_thermo;
      end else begin
        rel_thermo[lane] = run_thermo[LEVELS][lane];
      end
      rel[lane] = from_thermo(rel_thermo[lane]);
    end
  end

  // OUTPUT
  // Words that are not ready carry reliability 0, which also limits the next word's lane 0.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_thermo      <= '0;
      out.valid        <= 1'b0;
      out.ready        <= 1'b0;
      out.read_start   <= 1'b0;
      out.sector_start <= 1'b0;
      out.read_end     <= 1'b0;
      out.gate         <= '0;
    end else begin
      if (r3_valid) begin
        last_thermo <= r3_ready ? rel_thermo[LANES-1] : '0;
      end
      out.valid        <= r3_valid;
      out.ready        <= r3_ready;
      out.read_start   <= r3_read_start;
      out.sector_start <= r3_sector_start;
      out.read_end     <= r3_read_end;
      out.gate         <= r3_gate;
    end
  end

  always_ff @(posedge clk) begin
    out.nrz  <= r3_nrz;
    out.tent <= r3_tent;
    out.rel  <= r3_ready ? rel : '0;
  end

endmodule
