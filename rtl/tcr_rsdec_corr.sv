// Correction engine of the RS decoder, which takes the four interleaves in turn.
module tcr_rsdec_corr
  import tcr_pkg::*;
#(
    parameter int unsigned CORR_CYCLES = 920
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // syndrome handoff; syndromes and lists are held until the next one
    input  logic                                                  start,
    input  logic [INTERLEAVES-1:0][  RS_PARITY-1:0][   SYM_W-1:0] syn,
    input  logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0]               erase_count,
    input  logic [INTERLEAVES-1:0][  ERASE_MAX-1:0][RS_POS_W-1:0] erase_pos,
    input  logic [   PAD_BITS-1:0]                                pad_in,
    // slot port, on the slot being decoded
    output logic                                                  ram_en,
    output logic                                                  ram_we,
    output logic [SLOT_ADDR_W-1:0]                                ram_addr,
    output logic [SLOT_DATA_W-1:0]                                ram_wdata,
    input  logic [SLOT_DATA_W-1:0]                                ram_rdata,
    // result, held from done to the next start
    output logic                                                  done,
    output logic                                                  fail,
    output logic [STS_COUNT_W-1:0]                                corrected,
    output logic [STS_COUNT_W-1:0]                                erasures,
    output logic [   PAD_BITS-1:0]                                pad_out
);

  localparam int unsigned INTERLEAVE_W = $clog2(INTERLEAVES);
  localparam int unsigned TURN_W = INTERLEAVE_W + 1;
  localparam int unsigned DEG_W = $clog2(RS_PARITY + 1);
  localparam int unsigned TIMER_W = $clog2(CORR_CYCLES + 1);

  // FIXED SCHEDULE
  // done comes CORR_CYCLES after start whatever the pattern, so the CRC pass
  // and the status do not depend on the error count.
  logic               running;
  logic [TIMER_W-1:0] remaining;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running   <= 1'b0;
      remaining <= '0;
      done      <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running   <= 1'b1;
        remaining <= TIMER_W'(CORR_CYCLES - 1);
      end else if (running) begin
        if (remaining == '0) begin
          running <= 1'b0;
          done    <= 1'b1;
        end else begin
          remaining <= remaining - TIMER_W'(1);
        end
      end
    end
  end

  // SOLVER
  logic [      TURN_W-1:0]            solve_turn;
  logic [INTERLEAVE_W-1:0]            solve_interleave;
  logic                               kes_start;
  logic                               kes_busy;
  logic                               kes_ready;
  logic [     RS_PARITY:0][SYM_W-1:0] lambda;
  logic [   RS_PARITY-1:0][SYM_W-1:0] omega;
  logic [       DEG_W-1:0]            degree;
  logic                               search_load;

  assign solve_interleave = solve_turn[INTERLEAVE_W-1:0];
  assign kes_start = running && !kes_busy && solve_turn != TURN_W'(INTERLEAVES);

  tcr_rsdec_kes #(
      .DEG_W(DEG_W)
  ) u_kes (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (kes_start),
      .syn        (syn[solve_interleave]),
      .erase_count(erase_count[solve_interleave]),
      .erase_pos  (erase_pos[solve_interleave]),
      .busy       (kes_busy),
      .ready      (kes_ready),
      .take       (search_load),
      .lambda     (lambda),
      .omega      (omega),
      .degree     (degree)
  );

  // CHIEN SEARCH AND FORNEY
  // A pass starts when the root FIFO has drained and the correction bank of
  // its interleave has been written back. The turn moves on when the pass
  // takes the solver's result, so the solver reads one erasure list throughout.
  logic                chien_busy;
  logic                chien_finish;
  logic [   DEG_W-1:0] root_count;
  logic                flat;
  logic                err_valid;
  logic [RS_POS_W-1:0] err_pos;
  logic [   SYM_W-1:0] err_value;
  logic                open_ready;

  assign search_load = kes_ready && !chien_busy && open_ready;

  tcr_rsdec_chien #(
      .COUNT_W(DEG_W)
  ) u_chien (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (search_load),
      .lambda    (lambda),
      .omega     (omega),
      .busy      (chien_busy),
      .finish    (chien_finish),
      .root_count(root_count),
      .flat      (flat),
      .err_valid (err_valid),
      .err_pos   (err_pos),
      .err_value (err_value)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      solve_turn <= '0;
    end else if (search_load) begin
      solve_turn <= solve_turn + TURN_W'(1);
    end
  end

  // VERDICT
  // The degree and erasure count of the interleave in the Chien pass are kept
  // because the solver moves on to the next interleave.
  logic [      DEG_W-1:0] search_degree;
  logic [ERASE_CNT_W-1:0] search_erasures;
  logic [      DEG_W-1:0] nonzero;
  logic                   pass;

  always_ff @(posedge clk) begin
    if (search_load) begin
      search_degree   <= degree;
      search_erasures <= erase_count[solve_interleave];
    end
  end

  always_ff @(posedge clk) begin
    if (search_load) begin
      nonzero <= '0;
    end else if (err_valid && err_value != '0) begin
      nonzero <= nonzero + DEG_W'(1);
    end
  end

  assign pass = root_count == search_degree && !flat
      && {search_degree, 1'b0} <= (DEG_W + 1)'(RS_PARITY) + (DEG_W + 1)'(search_erasures);

  // SECTOR STATUS
  logic [STS_COUNT_W-1:0] erasure_total;

  always_comb begin
    erasure_total = '0;
    for (int i = 0; i < INTERLEAVES; i++) begin
      erasure_total = erasure_total + STS_COUNT_W'(erase_count[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fail      <= 1'b0;
      corrected <= '0;
      erasures  <= erasure_total;
    end else if (chien_finish) begin
      if (pass) begin
        corrected <= corrected + STS_COUNT_W'(nonzero);
      end else begin
        fail <= 1'b1;
      end
    end
  end

  // SLOT FIX-UP
  tcr_rsdec_fix #(
      .INTERLEAVE_W(INTERLEAVE_W)
  ) u_fix (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .pad_in         (pad_in),
      .pad_out        (pad_out),
      .open           (search_load),
      .open_interleave(solve_interleave),
      .open_ready     (open_ready),
      .err_valid      (err_valid),
      .err_pos        (err_pos),
      .err_value      (err_value),
      .verdict        (chien_finish),
      .verdict_pass   (pass),
      .ram_en         (ram_en),
      .ram_we         (ram_we),
      .ram_addr       (ram_addr),
      .ram_wdata      (ram_wdata),
      .ram_rdata      (ram_rdata)
  );

endmodule
