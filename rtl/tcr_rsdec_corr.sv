// Correction stage of the RS decoder: flags any nonzero syndrome and holds its worst-case time.
module tcr_rsdec_corr
  import tcr_pkg::*;
#(
    // Solver 80, Chien and Forney 116, then four read-modify-write passes of
    // 160 behind them, rounded up.
    parameter int unsigned CORR_CYCLES = 880
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    // syndrome handoff
    input  logic                                             start,
    input  logic [INTERLEAVES-1:0][RS_PARITY-1:0][SYM_W-1:0] syn,
    input  logic [   PAD_BITS-1:0]                           pad_in,
    // result, held from done to the next start
    output logic                                             done,
    output logic                                             fail,
    output logic [STS_COUNT_W-1:0]                           corrected,
    output logic [STS_COUNT_W-1:0]                           erasures,
    output logic [   PAD_BITS-1:0]                           pad_out
);

  localparam int unsigned COUNT_W = $clog2(CORR_CYCLES + 1);

  // FIXED SCHEDULE
  logic               running;
  logic [COUNT_W-1:0] remaining;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running   <= 1'b0;
      remaining <= '0;
      done      <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        running   <= 1'b1;
        remaining <= COUNT_W'(CORR_CYCLES - 1);
      end else if (running) begin
        if (remaining == '0) begin
          running <= 1'b0;
          done    <= 1'b1;
        end else begin
          remaining <= remaining - COUNT_W'(1);
        end
      end
    end
  end

  // RESULT
  // Without the correction engine every nonzero syndrome fails the sector and
  // the data and pad stay as received.
  always_ff @(posedge clk) begin
    if (start) begin
      fail    <= |syn;
      pad_out <= pad_in;
    end
  end

  assign corrected = '0;
  assign erasures  = '0;

endmodule
