module tcr_itr_loop_tb;
  import tcr_pkg::*;

  localparam longint STEP_MAX = 19_173_961;
  localparam int ERRORS_PER_READ = 50_000;
  localparam logic [OMEGA_W-1:0] READ_OMEGA[4] = '{
      26'd16_777_217,
      26'd16_861_102,
      26'd17_500_123,
      26'd19_173_000
  };

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b0;
  logic                           load = 1'b0;
  logic        [     OMEGA_W-1:0] omega = '0;
  logic                           acq_valid = 1'b0;
  logic signed [  NCO_FRAC_W-1:0] acq_prop = '0;
  logic signed [LOOP_DELTA_W-1:0] acq_delta = '0;
  logic                           jump_end;
  logic signed [   NCO_POS_W-1:0] step_mult        [LANES+1];
  logic        [     OMEGA_W-1:0] kick;
  logic        [     OMEGA_W-1:0] freq;

  tcr_itr_loop u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (load),
      .omega       (omega),
      .freeze      (1'b0),
      .kp_track    ('0),
      .ki_track    ('0),
      .acq_valid   (acq_valid),
      .acq_prop    (acq_prop),
      .acq_delta   (acq_delta),
      .clear       (1'b0),
      .out_valid   (1'b0),
      .out_last    (1'b0),
      .out_sector  (1'b0),
      .out_word    ('0),
      .error_valid (1'b0),
      .error_tag   ('0),
      .error       ('0),
      .error_hold  (1'b0),
      .count_before(4'(LANES)),
      .jump_valid  (1'b0),
      .jump        ('0),
      .jump_taken  (),
      .jump_end    (jump_end),
      .step_mult   (step_mult),
      .kick        (kick),
      .freq        (freq)
  );

  always #5 clk = ~clk;

  // REFERENCE INTEGRATOR
  // Q2.40 with the window of the read's omega. An error registered in one
  // cycle is added in the next, and LOOP_FREQ shows the result two cycles later.
  longint low_end;
  longint high_end;
  longint integ;
  longint due_q;
  logic   due_valid_q = 1'b0;
  logic   checking = 1'b0;
  longint expected_freq_q;
  int     clamps;
  int     errors;

  always @(posedge clk) begin
    if (checking && expected_freq_q != longint'(freq)) begin
      errors++;
      if (errors <= 5) $error("LOOP_FREQ 0x%0x, reference 0x%0x", freq, expected_freq_q);
    end
    expected_freq_q <= integ >>> 16;
    if (due_valid_q) begin
      integ = integ + due_q;
      if (integ < low_end) begin
        integ = low_end;
        clamps++;
      end else if (integ > high_end) begin
        integ = high_end;
        clamps++;
      end
    end
    due_valid_q <= acq_valid;
    due_q <= longint'(acq_delta);
  end

  // Errors of every size up to the full increment range, so that both window
  // ends are hit often.
  task automatic read(logic [OMEGA_W-1:0] read_omega);
    checking = 1'b0;
    @(negedge clk);
    omega = read_omega;
    load  = 1'b1;
    @(negedge clk);
    load     = 1'b0;
    low_end  = (longint'(read_omega) << 16) - (longint'(read_omega) << 8);
    high_end = (longint'(read_omega) << 16) + (longint'(read_omega) << 8);
    if (low_end < (longint'(1) << 40)) low_end = longint'(1) << 40;
    if (high_end > ((STEP_MAX + 1) << 16) - 1) high_end = ((STEP_MAX + 1) << 16) - 1;
    integ = longint'(read_omega) << 16;
    repeat (3) @(negedge clk);
    checking = 1'b1;
    for (int i = 0; i < ERRORS_PER_READ; i++) begin
      acq_valid = $urandom_range(3) != 0;
      acq_delta = LOOP_DELTA_W'($signed({$urandom, $urandom}) >>> $urandom_range(40, 21));
      @(negedge clk);
    end
    acq_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    foreach (READ_OMEGA[r]) read(READ_OMEGA[r]);
    $display("%0d reads, %0d clamps", $size(READ_OMEGA), clamps);
    if (clamps == 0) begin
      errors++;
      $error("no error reached a window end");
    end
    $display("tcr_itr_loop_tb: %0d passed, %0d failed", errors == 0, errors != 0);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
