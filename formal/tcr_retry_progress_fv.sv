// Formal harness of the decode schedule's trial, iteration and pass counts, with free trial and suspect units.
module tcr_retry_progress_fv
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    // complete sectors
    input logic                                 complete,
    input logic       [SLOT_IDX_W-1:0]          complete_slot,
    input retry_cfg_t [     SLOTS-1:0]          cfg,
    input logic       [     SLOTS-1:0][INTERLEAVES-1:0][CAND_CNT_W-1:0] cand_limit,
    // output unit
    input logic                                 corr_ready,
    input logic                                 write_done,
    input logic                                 crc_done,
    input logic                                 crc_match
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned ENTRY_W = $clog2(TABLE_ENTRIES + 1);

  // Codes of the scheduler's state enum, which cannot be named from here.
  localparam logic [4:0] STATE_ITERATION = 5'd2;
  localparam logic [4:0] STATE_TURN = 5'd3;
  localparam logic [4:0] STATE_ENTRY = 5'd4;
  localparam logic [4:0] STATE_SUSPECT = 5'd5;
  localparam logic [4:0] STATE_LAUNCH = 5'd6;
  localparam logic [4:0] STATE_TRIAL = 5'd7;
  localparam logic [4:0] STATE_NEXT = 5'd8;
  localparam logic [4:0] STATE_ITERATION_END = 5'd9;
  localparam logic [4:0] STATE_PASS_END = 5'd10;
  localparam logic [4:0] STATE_WRITE = 5'd11;
  localparam logic [4:0] STATE_CHECK = 5'd12;
  localparam logic [4:0] STATE_CRC = 5'd13;
  localparam logic [4:0] STATE_REMOVE = 5'd14;

  // RESET AT THE FIRST CYCLE
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // DESIGN
  // The rank lists, syndromes and corrections are cut. Trials and suspect
  // orders are free units that answer at any time after their start.
  tcr_retry_rank_if rank_bus ();
  tcr_retry_slot_if slot_bus ();
  tcr_retry_wb_if   wb_bus ();
  tcr_retry_evt_if  evt_bus ();

  assign rank_bus.list          = '0;
  assign slot_bus.complete      = complete;
  assign slot_bus.complete_slot = complete_slot;
  assign slot_bus.cfg           = cfg;
  assign slot_bus.cand_limit    = cand_limit;
  assign slot_bus.syn           = '0;
  assign wb_bus.corr_ready      = corr_ready;
  assign wb_bus.write_done      = write_done;
  assign wb_bus.crc_done        = crc_done;
  assign wb_bus.crc_match       = crc_match;

  tcr_retry_sched u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .rank (rank_bus.sched),
      .slot (slot_bus.sched),
      .wb   (wb_bus.sched),
      .evt  (evt_bus.sched)
  );

  // ENVIRONMENT
  // At most two sectors wait, a write job ends after its end is taken and a
  // CRC pass after its start.
  logic [1:0] waiting;
  logic       job_wait;
  logic       crc_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting  <= '0;
      job_wait <= 1'b0;
      crc_open <= 1'b0;
    end else begin
      waiting <= waiting + 2'(complete) - 2'(wb_bus.decode_end);
      if (wb_bus.corr_end && corr_ready) begin
        job_wait <= 1'b1;
      end else if (write_done) begin
        job_wait <= 1'b0;
      end
      if (wb_bus.crc_start) begin
        crc_open <= 1'b1;
      end else if (crc_done) begin
        crc_open <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (complete) begin
        assume (waiting < 2'd2);
      end
      if (write_done) begin
        assume (job_wait);
      end
      if (crc_done) begin
        assume (crc_open);
      end
    end
  end

  // COUNTS
  // T is the sector's table length and T_s its suspect entries.
  logic [    ENTRY_W-1:0] entries;
  logic [    ENTRY_W-1:0] suspects;
  logic                   turn_start;
  logic                   iteration_start;
  logic                   first_pass;
  logic                   first_iteration;
  logic [    COUNT_W-1:0] turn_trials;
  logic [    COUNT_W-1:0] turn_orders;
  logic [    COUNT_W-1:0] pass_iterations;
  logic [    COUNT_W-1:0] passes;
  logic [    COUNT_W-1:0] jobs;
  logic [    COUNT_W-1:0] crc_passes;
  logic [    COUNT_W-1:0] turn_bound;
  logic [INTERLEAVES-1:0] open;
  logic [    COUNT_W-1:0] open_count;
  logic                   first_pass_q;
  logic                   pass_change;  // the second pass starts in this cycle
  logic [    COUNT_W-1:0] iterations_before;  // of this pass, before this cycle

  always_ff @(posedge clk) begin
    first_pass_q <= first_pass;
  end

  assign pass_change       = first_pass_q && !first_pass;
  assign iterations_before = pass_change ? '0 : pass_iterations;

  assign entries         = u_sched.entries;
  assign turn_start      = u_sched.state == STATE_TURN;
  assign iteration_start = u_sched.state == STATE_ITERATION;
  assign first_pass      = u_sched.first_pass;
  assign first_iteration = u_sched.first_iteration;
  assign open            = u_sched.open;

  always_comb begin
    suspects   = '0;
    open_count = '0;
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      if (ENTRY_W'(i) < entries && u_sched.table_suspect[i]) begin
        suspects = suspects + ENTRY_W'(1);
      end
    end
    for (int u = 0; u < INTERLEAVES; u++) begin
      open_count = open_count + COUNT_W'(open[u]);
    end
  end

  // trial 0 in the first iteration of the first pass, the table in the
  // first iteration of a pass, its suspect entries in later iterations
  assign turn_bound = COUNT_W'(first_pass && first_iteration)
      + COUNT_W'(first_iteration ? entries : suspects);

  always_ff @(posedge clk) begin
    if (!rst_n || wb_bus.decode_start) begin
      turn_trials     <= '0;
      turn_orders     <= '0;
      pass_iterations <= '0;
      passes          <= COUNT_W'(1);
      jobs            <= '0;
      crc_passes      <= '0;
    end else begin
      if (turn_start || u_sched.state == STATE_NEXT) begin
        turn_trials <= '0;
        turn_orders <= '0;
      end else begin
        turn_trials <= turn_trials + COUNT_W'(u_sched.trial_start);
        turn_orders <= turn_orders + COUNT_W'(u_sched.suspect_start);
      end
      if (first_pass_q && !first_pass) begin
        pass_iterations <= COUNT_W'(iteration_start);
        passes          <= passes + COUNT_W'(1);
      end else if (iteration_start) begin
        pass_iterations <= pass_iterations + COUNT_W'(1);
      end
      jobs       <= jobs + COUNT_W'(u_sched.job_start);
      crc_passes <= crc_passes + COUNT_W'(wb_bus.crc_start);
    end
  end


  // PROPERTIES
  // The counts restart at the decode start, which is the cycle after.
  always_comb begin
    if (rst_n && evt_bus.decode_busy && !wb_bus.decode_start) begin
      assert (turn_trials <= turn_bound);
      assert (turn_orders <= COUNT_W'(1));
      assert (iterations_before <= COUNT_W'(4));
      if (iteration_start) begin
        assert (open_count + iterations_before <= COUNT_W'(INTERLEAVES));
      end
      assert (passes + COUNT_W'(pass_change) <= COUNT_W'(2));
      assert (jobs <= COUNT_W'(3));
      assert (crc_passes <= COUNT_W'(2));
    end
  end

  // HELPERS FOR THE INDUCTION
  logic [4:0]         sched_state;
  logic               in_iteration;
  logic [COUNT_W-1:0] entries_run;  // table entries before the pointer that may run
  logic [COUNT_W-1:0] trials_now;
  logic               fixed_run;
  logic               in_turn;
  logic [COUNT_W-1:0] jobs_now;

  assign sched_state  = u_sched.state;
  assign in_iteration = sched_state >= STATE_TURN && sched_state <= STATE_ITERATION_END;
  assign in_turn      = sched_state > STATE_TURN && sched_state <= STATE_NEXT;
  assign trials_now   = turn_trials + COUNT_W'(u_sched.trial_start);
  assign fixed_run    = first_pass && first_iteration && !(u_sched.fixed_due
      && (sched_state == STATE_TURN || sched_state == STATE_ENTRY || sched_state == STATE_LAUNCH));

  always_comb begin
    entries_run = '0;
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      if (ENTRY_W'(i) < u_sched.entry && (first_iteration || u_sched.table_suspect[i])) begin
        entries_run = entries_run + COUNT_W'(1);
      end
    end
  end

  always_comb begin
    if (rst_n && evt_bus.decode_busy && !wb_bus.decode_start) begin
      assert (entries <= ENTRY_W'(TABLE_ENTRIES));
      if (in_turn) begin
        assert (u_sched.entry <= entries);
      end
      assert (trials_now <= COUNT_W'(fixed_run) + entries_run
              + COUNT_W'((sched_state == STATE_TRIAL || sched_state == STATE_NEXT)
                         && !u_sched.trial_fixed && u_sched.entry < entries));
      if ((sched_state == STATE_LAUNCH || sched_state == STATE_TRIAL) && !u_sched.trial_fixed) begin
        assert (u_sched.entry < entries && (first_iteration || u_sched.table_suspect[u_sched.entry]));
      end
      if (u_sched.trial_start) begin
        assert (sched_state == STATE_TRIAL);
      end
      if (in_turn && sched_state != STATE_NEXT) begin
        assert (open[u_sched.turn]);
      end
      for (int u = 0; u < INTERLEAVES; u++) begin
        assert (u_sched.il_state[u] != 2'd3);
      end
      if (in_turn && u_sched.fixed_due) begin
        assert (first_pass && first_iteration && u_sched.entry == '0);
      end
      if (in_turn && u_sched.fixed_due) begin
        assert (sched_state != STATE_SUSPECT && turn_orders == '0 && !u_sched.order_ready);
        if (sched_state == STATE_LAUNCH || sched_state == STATE_TRIAL) begin
          assert (u_sched.trial_fixed);
        end
        assert (trials_now <= COUNT_W'(sched_state == STATE_TRIAL || sched_state == STATE_NEXT));
      end
      if (in_turn && u_sched.trial_fixed && sched_state == STATE_TRIAL) begin
        assert (u_sched.fixed_due && first_pass && first_iteration);
      end
      if (!in_iteration) begin
        assert (turn_trials == '0 && !u_sched.trial_start);
      end
      if (sched_state == STATE_ITERATION) begin
        assert (open_count != '0);
      end
      if (sched_state == STATE_REMOVE) begin
        assert (u_sched.provisional != '0);
      end
      if (in_iteration) begin
        assert (open_count + pass_iterations <= COUNT_W'(INTERLEAVES) + COUNT_W'(!u_sched.accepted_any));
        assert (pass_iterations != '0 && !pass_change);
      end
      if (sched_state == STATE_TURN || !in_iteration) begin
        assert (turn_orders == '0);
      end
      if (turn_orders != '0 || u_sched.suspect_start) begin
        assert (u_sched.order_ready || sched_state == STATE_SUSPECT);
      end
      if (sched_state == STATE_SUSPECT) begin
        assert (!u_sched.order_ready && turn_orders + COUNT_W'(u_sched.suspect_start) == COUNT_W'(1));
      end
      if (in_turn && u_sched.order_ready) begin
        assert (turn_orders == COUNT_W'(1) && !u_sched.suspect_start);
      end
      if (in_turn && turn_orders == '0 && !u_sched.suspect_start) begin
        assert (!u_sched.order_ready);
      end
      assert (passes + COUNT_W'(pass_change) == (first_pass ? COUNT_W'(1) : COUNT_W'(2)));
      // write jobs and CRC passes so far, by the step of the pass
      jobs_now = jobs + COUNT_W'(u_sched.job_start);
      if (in_iteration || sched_state == STATE_ITERATION || sched_state == STATE_PASS_END) begin
        assert (!u_sched.job_start && jobs == (first_pass ? '0 : COUNT_W'(2))
                && crc_passes == (first_pass ? '0 : COUNT_W'(1)));
      end
      if (sched_state == STATE_WRITE) begin
        assert (jobs_now == (first_pass ? COUNT_W'(1) : COUNT_W'(3))
                && crc_passes == (first_pass ? '0 : COUNT_W'(1)));
      end
      if (sched_state == STATE_CHECK) begin
        assert (jobs == (first_pass ? COUNT_W'(1) : COUNT_W'(3))
                && crc_passes == (first_pass ? '0 : COUNT_W'(1)));
      end
      if (sched_state == STATE_CRC) begin
        assert (jobs == (first_pass ? COUNT_W'(1) : COUNT_W'(3))
                && crc_passes == (first_pass ? COUNT_W'(1) : COUNT_W'(2)));
      end
      if (sched_state == STATE_REMOVE) begin
        assert (first_pass && jobs_now == COUNT_W'(2) && crc_passes == COUNT_W'(1));
      end
      if (sched_state > STATE_REMOVE) begin
        assert (!u_sched.job_start && jobs == (first_pass ? COUNT_W'(1) : COUNT_W'(3))
                && crc_passes <= (first_pass ? COUNT_W'(1) : COUNT_W'(2)));
      end
    end
  end

endmodule
