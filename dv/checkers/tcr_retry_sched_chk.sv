// Bound checker of the retry scheduler.
module tcr_retry_sched_chk
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
#(
    parameter int unsigned QUEUE_W = 2
) (
    input logic                                    clk,
    input logic                                    rst_n,
    // sectors
    input logic                                    complete,
    input logic                                    decode_busy,
    // complete queue
    input logic [     QUEUE_W-1:0]                 queued,
    input logic                                    queue_pop,
    input logic [       SLOTS-1:0][SLOT_IDX_W-1:0] queue,
    // decode jobs
    input logic                                    decode_start,
    input logic [  SLOT_IDX_W-1:0]                 decode_slot,
    input logic                                    decode_end,
    input logic                                    corr_valid,
    input logic                                    corr_ready,
    input logic [INTERLEAVE_W-1:0]                 corr_interleave,
    input logic [    RS_POS_W-1:0]                 corr_index,
    input logic [       SYM_W-1:0]                 corr_value,
    input logic                                    corr_end,
    input logic                                    write_done,
    input logic                                    crc_start,
    input logic                                    crc_done,
    // trials
    input logic                                    trial_start,
    input logic                                    trial_done,
    input logic [ ERASE_CNT_W-1:0]                 trial_k,
    input logic [   ERASE_MAX-1:0][  RS_POS_W-1:0] erase_pos,
    // suspect orders
    input logic                                    suspect_start,
    input logic                                    suspect_done,
    input logic [    RANK_LEN-1:0][  RS_POS_W-1:0] suspect_order,
    // passes, iterations and turns
    input logic                                    turn_start,
    input logic                                    turn_end,
    input logic                                    iteration_start,
    input logic                                    first_pass,
    input logic                                    first_iteration,
    input logic [ INTERLEAVES-1:0]                 open,
    input logic [             3:0]                 entries,
    input logic [TABLE_ENTRIES-1:0]                table_suspect,
    input logic                                    job_start,
    input logic                                    list_valid,
    input logic [    RS_POS_W-1:0]                 list_index
);

  localparam int unsigned TIMER_W = 16;
  localparam int unsigned LIST_W = $clog2(SUSPECT_MAX + 2);
  localparam int unsigned PAYLOAD_W = INTERLEAVE_W + RS_POS_W + SYM_W + 1;

  default clocking cb @(posedge clk);
  endclocking

  // DECODE AND JOB STATE
  logic                               decoding;
  logic                               job_open;  // entries sent, corr_end not yet accepted
  logic                               job_pending;  // corr_end accepted, write_done not yet seen
  logic                               crc_pending;
  logic                               handshake;
  logic [              PAYLOAD_W-1:0] payload;
  logic                               entry_seen;
  logic [INTERLEAVE_W + RS_POS_W-1:0] entry_key;

  assign handshake = corr_valid && corr_ready;
  assign payload   = {corr_interleave, corr_index, corr_value, corr_end};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding    <= 1'b0;
      job_open    <= 1'b0;
      job_pending <= 1'b0;
      crc_pending <= 1'b0;
      entry_seen  <= 1'b0;
    end else begin
      if (decode_start) begin
        decoding <= 1'b1;
      end else if (decode_end) begin
        decoding <= 1'b0;
      end
      if (handshake) begin
        job_open    <= !corr_end;
        job_pending <= corr_end;
        entry_seen  <= !corr_end;
        entry_key   <= {corr_interleave, corr_index};
      end else if (write_done) begin
        job_pending <= 1'b0;
      end
      if (crc_start) begin
        crc_pending <= 1'b1;
      end else if (crc_done) begin
        crc_pending <= 1'b0;
      end
    end
  end

  // COMPLETE QUEUE
  a_queue_bound :
  assert property (disable iff (!rst_n) queued <= QUEUE_W'(SLOTS))
  else $error("more complete sectors than slots");

  a_queue_no_overflow :
  assert property (disable iff (!rst_n) complete && !queue_pop |-> queued < QUEUE_W'(SLOTS))
  else $error("complete with the queue full");

  a_queue_no_underflow :
  assert property (disable iff (!rst_n) queue_pop |-> queued != '0)
  else $error("queue popped empty");

  a_queue_distinct :
  assert property (disable iff (!rst_n) queued == QUEUE_W'(SLOTS) |-> queue[0] != queue[1])
  else $error("one slot queued twice");

  a_decode_from_head :
  assert property (disable iff (!rst_n) decode_start |-> decode_slot == queue[0] && queued != '0)
  else $error("decode of a slot other than the queue head");

  // DECODE PAIRING
  a_decode_start_alone :
  assert property (disable iff (!rst_n) decode_start |-> !decoding)
  else $error("decode_start during a decode");

  a_decode_end_paired :
  assert property (disable iff (!rst_n) decode_end |-> decoding && !decode_start)
  else $error("decode_end without a decode");

  a_decode_slot_held :
  assert property (disable iff (!rst_n) decoding && !decode_end |=> $stable(decode_slot))
  else $error("decode_slot changed during a decode");

  a_decode_end_quiet :
  assert property (disable iff (!rst_n)
      decode_end |-> !corr_valid && !job_open && !job_pending && !crc_pending)
  else $error("decode_end with a job or CRC pass open");

  // CORRECTION STREAM
  a_corr_in_job :
  assert property (disable iff (!rst_n) corr_valid |-> decoding && !job_pending && !crc_pending)
  else $error("correction entry outside a job");

  a_corr_held :
  assert property (disable iff (!rst_n) corr_valid && !corr_ready |=> corr_valid && $stable(
      payload
  ))
  else $error("correction entry dropped or changed before corr_ready");

  a_corr_ascending :
  assert property (disable iff (!rst_n)
      corr_valid && entry_seen |-> {corr_interleave, corr_index} > entry_key)
  else $error("correction entries not in ascending interleave and index");

  a_corr_zero_alone :
  assert property (disable iff (!rst_n) corr_valid && corr_value == '0 |-> corr_end && !entry_seen)
  else $error("zero correction value inside a job");

  a_write_done_paired :
  assert property (disable iff (!rst_n) write_done |-> job_pending)
  else $error("write_done without a finished job");

  a_crc_after_write :
  assert property (disable iff (!rst_n)
      crc_start |-> decoding && !corr_valid && !job_open && !job_pending && !crc_pending)
  else $error("crc_start during a job or a CRC pass");

  // TRIAL TIME
  logic               trial_running;
  logic [TIMER_W-1:0] trial_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trial_running <= 1'b0;
      trial_cycles  <= '0;
    end else if (trial_start) begin
      trial_running <= 1'b1;
      trial_cycles  <= TIMER_W'(1);
    end else if (trial_running) begin
      trial_running <= !trial_done;
      trial_cycles  <= trial_cycles + TIMER_W'(1);
    end
  end

  a_trial_cycles :
  assert property (disable iff (!rst_n)
      trial_running |-> trial_cycles <= TIMER_W'(TRIAL_CYCLES_MAX))
  else $error("trial running for %0d cycles", trial_cycles);

  a_trial_alone :
  assert property (disable iff (!rst_n) trial_start |-> !trial_running)
  else $error("trial started while another runs");

  // DISTINCT ERASURES
  function automatic logic distinct(input logic [ERASE_MAX-1:0][RS_POS_W-1:0] pos,
                                    input logic [ERASE_CNT_W-1:0] count);
    distinct = 1'b1;
    for (int i = 0; i < ERASE_MAX; i++) begin
      for (int j = i + 1; j < ERASE_MAX; j++) begin
        if (j < int'(count) && pos[i] == pos[j]) begin
          distinct = 1'b0;
        end
      end
    end
  endfunction

  a_erasures_distinct :
  assert property (disable iff (!rst_n) trial_start |-> distinct(erase_pos, trial_k))
  else $error("erasure set with a repeated index");

  a_erasures_in_range :
  assert property (disable iff (!rst_n) trial_start |-> trial_k <= ERASE_CNT_W'(ERASE_MAX))
  else $error("erasure count %0d", trial_k);

  // SUSPECT ORDER TIME
  logic               suspect_running;
  logic [TIMER_W-1:0] suspect_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      suspect_running <= 1'b0;
      suspect_cycles  <= '0;
    end else if (suspect_start) begin
      suspect_running <= 1'b1;
      suspect_cycles  <= TIMER_W'(1);
    end else if (suspect_running) begin
      suspect_running <= !suspect_done;
      suspect_cycles  <= suspect_cycles + TIMER_W'(1);
    end
  end

  a_suspect_cycles :
  assert property (disable iff (!rst_n)
      suspect_running |-> suspect_cycles <= TIMER_W'(SUSPECT_CYCLES_MAX))
  else $error("suspect order running for %0d cycles", suspect_cycles);

  // SUSPECT LIST
  logic [  LIST_W-1:0] listed;
  logic [RS_POS_W-1:0] list_last;

  always_ff @(posedge clk) begin
    if (!rst_n || suspect_start) begin
      listed <= '0;
    end else if (list_valid) begin
      listed    <= listed + LIST_W'(1);
      list_last <= list_index;
    end
  end

  a_list_ascending :
  assert property (disable iff (!rst_n) list_valid && listed != '0 |-> list_index > list_last)
  else $error("suspect list not strictly ascending");

  a_list_length :
  assert property (disable iff (!rst_n) list_valid |-> listed < LIST_W'(SUSPECT_MAX))
  else $error("suspect list longer than %0d", SUSPECT_MAX);

  function automatic logic all_distinct(input logic [RANK_LEN-1:0][RS_POS_W-1:0] order);
    all_distinct = 1'b1;
    for (int i = 0; i < RANK_LEN; i++) begin
      for (int j = i + 1; j < RANK_LEN; j++) begin
        if (order[i] == order[j]) begin
          all_distinct = 1'b0;
        end
      end
    end
  endfunction

  a_order_distinct :
  assert property (disable iff (!rst_n) suspect_done |-> all_distinct(suspect_order))
  else $error("suspect order holds an index twice");

  a_list_in_range :
  assert property (disable iff (!rst_n) list_valid |-> list_index < RS_POS_W'(RS_N))
  else $error("suspect index %0d out of range", list_index);

  // DECODE START
  logic               start_waiting;
  logic [TIMER_W-1:0] start_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      start_waiting <= 1'b0;
      start_cycles  <= '0;
    end else if (decode_start) begin
      start_waiting <= 1'b0;
    end else if (complete && !decode_busy && !start_waiting) begin
      start_waiting <= 1'b1;
      start_cycles  <= TIMER_W'(1);
    end else if (start_waiting) begin
      start_cycles <= start_cycles + TIMER_W'(1);
    end
  end

  a_decode_start_cycles :
  assert property (disable iff (!rst_n)
      start_waiting |-> start_cycles <= TIMER_W'(DECODE_START_MAX))
  else $error("complete sector waiting %0d cycles for its decode", start_cycles);

  // WORK PER DECODE
  // A turn runs trial 0 in the first iteration of the first pass, the table
  // in the first iteration of a pass and its suspect entries later, and forms
  // one suspect order at most. These give the pass and decode bounds of the
  // specification's timing section.
  localparam int unsigned COUNT_W = 8;

  logic [COUNT_W-1:0] turn_trials;
  logic [COUNT_W-1:0] turn_orders;
  logic [COUNT_W-1:0] pass_iterations;
  logic [COUNT_W-1:0] iterations_before;
  logic [COUNT_W-1:0] passes;
  logic [COUNT_W-1:0] jobs;
  logic [COUNT_W-1:0] crc_passes;
  logic [COUNT_W-1:0] turn_bound;
  logic [COUNT_W-1:0] suspects;
  logic [COUNT_W-1:0] open_count;
  logic               first_pass_q;
  logic               pass_change;

  always_comb begin
    suspects = '0;
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      if (i < int'(entries) && table_suspect[i]) begin
        suspects++;
      end
    end
    open_count = COUNT_W'($countones(open));
  end

  assign turn_bound = COUNT_W'(first_pass && first_iteration)
      + (first_iteration ? COUNT_W'(entries) : suspects);
  assign pass_change = first_pass_q && !first_pass;
  assign iterations_before = pass_change ? '0 : pass_iterations;

  always_ff @(posedge clk) begin
    first_pass_q <= first_pass;
    if (!rst_n || decode_start) begin
      turn_trials     <= '0;
      turn_orders     <= '0;
      pass_iterations <= '0;
      passes          <= COUNT_W'(1);
      jobs            <= '0;
      crc_passes      <= '0;
    end else begin
      if (turn_start || turn_end) begin
        turn_trials <= '0;
        turn_orders <= '0;
      end else begin
        turn_trials <= turn_trials + COUNT_W'(trial_start);
        turn_orders <= turn_orders + COUNT_W'(suspect_start);
      end
      if (pass_change) begin
        pass_iterations <= COUNT_W'(iteration_start);
        passes          <= passes + COUNT_W'(1);
      end else if (iteration_start) begin
        pass_iterations <= pass_iterations + COUNT_W'(1);
      end
      jobs       <= jobs + COUNT_W'(job_start);
      crc_passes <= crc_passes + COUNT_W'(crc_start);
    end
  end

  a_turn_trials :
  assert property (disable iff (!rst_n) decode_busy && !decode_start |-> turn_trials <= turn_bound)
  else $error("turn ran %0d trials, more than %0d", turn_trials, turn_bound);

  a_turn_orders :
  assert property (disable iff (!rst_n) decode_busy && !decode_start |-> turn_orders <= COUNT_W'(1))
  else $error("turn formed more than one suspect order");

  a_pass_iterations :
  assert property (disable iff (!rst_n) decode_busy && !decode_start && iteration_start
      |-> open_count + iterations_before <= COUNT_W'(INTERLEAVES))
  else $error("iteration %0d of a pass with %0d interleaves open", iterations_before + 1, open_count);

  a_passes :
  assert property (disable iff (!rst_n) decode_busy && !decode_start
      |-> passes + COUNT_W'(pass_change) <= COUNT_W'(2) && jobs <= COUNT_W'(3)
          && crc_passes <= COUNT_W'(2))
  else $error("decode beyond two passes, three write jobs or two CRC passes");

endmodule


bind tcr_retry_sched tcr_retry_sched_chk #(
    .QUEUE_W(QUEUE_W)
) u_retry_sched_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .complete       (slot.complete),
    .decode_busy    (evt.decode_busy),
    .queued         (queued),
    .queue_pop      (pop),
    .queue          (queue),
    .decode_start   (wb.decode_start),
    .decode_slot    (wb.decode_slot),
    .decode_end     (wb.decode_end),
    .corr_valid     (wb.corr_valid),
    .corr_ready     (wb.corr_ready),
    .corr_interleave(wb.corr_interleave),
    .corr_index     (wb.corr_index),
    .corr_value     (wb.corr_value),
    .corr_end       (wb.corr_end),
    .write_done     (wb.write_done),
    .crc_start      (wb.crc_start),
    .crc_done       (wb.crc_done),
    .trial_start    (trial_start),
    .trial_done     (engine_done),
    .trial_k        (trial_k),
    .erase_pos      (erase_pos),
    .suspect_start  (suspect_start),
    .suspect_done   (suspect_done),
    .suspect_order  (suspect_order),
    .turn_start     (state == SCH_TURN),
    .turn_end       (state == SCH_NEXT),
    .iteration_start(state == SCH_ITERATION),
    .first_pass     (first_pass),
    .first_iteration(first_iteration),
    .open           (open),
    .entries        (entries),
    .table_suspect  (table_suspect),
    .job_start      (job_start),
    .list_valid     (u_suspect.list_valid),
    .list_index     (u_suspect.list_index)
);
