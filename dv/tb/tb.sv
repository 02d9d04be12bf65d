module tb;
  import tcr_tb_pkg::*;

  localparam longint NEVER = 64'sh3fff_ffff_ffff_ffff;
  localparam int MAX_ERRORS = 20;
  localparam int APB_WAIT_LIMIT = 2000;
  localparam int SEQ_MASK = 'hFFFF;

  // PORTS
  logic        clk = 1'b1;
  logic        rst_n;
  logic [47:0] adc_data;
  logic        read_gate;
  logic [ 3:0] zone_sel;
  logic [63:0] m_axis_tdata;
  logic        m_axis_tvalid;
  logic        m_axis_tready;
  logic        m_axis_tlast;
  logic        sts_fail;
  logic [ 7:0] sts_corrected;
  logic [ 7:0] sts_erasures;
  logic [15:0] sts_seq;
  logic        sts_overrun_before;
  logic        evt_sync_found;
  logic        evt_sync_timeout;
  logic        evt_sector_end;
  logic        evt_abort;
  logic        evt_overrun;
  logic        evt_zone_error;
  logic        tap_valid;
  logic [ 9:0] tap_value;
  logic [ 3:0] tap_score;
  logic        tap_cand;
  logic        tap_first;
  logic        tap_last;
  logic        tap_abort;
  logic [15:0] tap_seq;
  logic [ 5:0] tap_cap;
  logic [13:0] paddr;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  always #5 clk = ~clk;

  tcr_top u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .adc_data          (adc_data),
      .read_gate         (read_gate),
      .zone_sel          (zone_sel),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tlast      (m_axis_tlast),
      .sts_fail          (sts_fail),
      .sts_corrected     (sts_corrected),
      .sts_erasures      (sts_erasures),
      .sts_seq           (sts_seq),
      .sts_overrun_before(sts_overrun_before),
      .evt_sync_found    (evt_sync_found),
      .evt_sync_timeout  (evt_sync_timeout),
      .evt_sector_end    (evt_sector_end),
      .evt_abort         (evt_abort),
      .evt_overrun       (evt_overrun),
      .evt_zone_error    (evt_zone_error),
      .tap_valid         (tap_valid),
      .tap_value         (tap_value),
      .tap_score         (tap_score),
      .tap_cand          (tap_cand),
      .tap_first         (tap_first),
      .tap_last          (tap_last),
      .tap_abort         (tap_abort),
      .tap_seq           (tap_seq),
      .tap_cap           (tap_cap),
      .paddr             (paddr),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr)
  );

  // ERASURE LISTS AT THE HANDOFF
  // Probed inside the design, so that a test can compare them entry by entry
  // with the twin's. Kept only while a test asks for them.
  typedef struct {
    int count[tcr_pkg::INTERLEAVES];
    int index[tcr_pkg::INTERLEAVES][tcr_pkg::ERASE_MAX];
  } handoff_t;

  bit keep_handoffs = 1'b0;
  handoff_t handoffs[$];

`ifndef TCR_GATE_LEVEL
  always @(posedge clk) begin
    if (keep_handoffs && rst_n === 1'b1 && u_dut.sym_bus.sector_done === 1'b1) begin
      handoff_t lists;
      for (int i = 0; i < tcr_pkg::INTERLEAVES; i++) begin
        lists.count[i] = int'(u_dut.sym_bus.erase_count[i]);
        for (int e = 0; e < tcr_pkg::ERASE_MAX; e++)
          lists.index[i][e] = int'(u_dut.sym_bus.erase_pos[i][e]);
      end
      handoffs.push_back(lists);
    end
  end
`endif

  // RUN CONTROL
  string test_name = "single_sector";
  string case_dir = "dv/tests/cases";
  int seed = 1;
  longint max_cycles = 200_000;
  int event_slack = 64;
  string step = "start";
  int errors;
  tcr_rng rng;
  tcr_rng bus_rng;
  tcr_rng ready_rng;

  // The cycle being sampled at the falling edge, and the cycle just started
  // after a rising edge. Test code runs right after rising edges.
  longint cycle;
  event cycle_done;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors >= MAX_ERRORS) $fatal(1, "%0d errors, test %s stopped", errors, test_name);
  endfunction

  // INPUT SCHEDULE
  // Tests change these only for cycles after the current one, so the rising
  // edge process reads them without a race.
  typedef struct {
    longint at;
    int zone;
  } zone_change_t;

  localparam int READY_ALWAYS = 0;
  localparam int READY_RANDOM = 1;
  localparam int READY_BURST = 2;

  longint reset_from = 0;
  longint reset_until = 4;
  longint gate_rise_at = NEVER;
  longint gate_fall_at = NEVER;
  zone_change_t zone_plan[$];
  int zone_now;
  int ready_mode = READY_ALWAYS;
  int ready_percent = 100;
  bit ready_burst_on = 1'b1;
  longint stall_from = NEVER;
  longint stall_until = NEVER;
  // From splice_at on, ADC words come from a second rendering of the track,
  // which writes the later sectors at another phase.
  longint splice_at = NEVER;
  longint splice_words[];
  // A replayed read puts its rise on a given ADC word of the channel's noise.
  longint adc_shift = 0;

  function automatic bit ready_value(longint at);
    if (at >= stall_from && at < stall_until) return 1'b0;
    case (ready_mode)
      READY_RANDOM: return ready_rng.chance(ready_percent);
      READY_BURST: begin
        if (ready_rng.chance(ready_burst_on ? 2 : 4)) ready_burst_on = !ready_burst_on;
        return ready_burst_on;
      end
      default: return 1'b1;
    endcase
  endfunction

  task automatic drive_inputs();
    while (zone_plan.size() != 0 && zone_plan[0].at <= cycle) zone_now = zone_plan.pop_front().zone;
    rst_n <= !(cycle >= reset_from && cycle < reset_until);
    if (cycle >= splice_at && cycle - splice_at < longint'(splice_words.size()))
      adc_data <= 48'(splice_words[cycle-splice_at]);
    else adc_data <= 48'(tcr_chan_adc_word(cycle + adc_shift));
    read_gate <= cycle >= gate_rise_at && cycle < gate_fall_at;
    zone_sel <= 4'(zone_now);
    m_axis_tready <= ready_value(cycle);
  endtask

  // Cycle 0 is driven at time 0, every later cycle right after its rising edge.
  always begin
    drive_inputs();
    @(posedge clk);
  end

`ifdef TCR_SYSTEM
  // RETRY DECODER ON THE TAP
  // It has its own reset and ready, so that a test can reset the channel
  // alone or stall the retry output.
  import tcr_tb_sys_pkg::*;

  logic        retry_rst_n;
  logic [63:0] retry_tdata;
  logic        retry_tvalid;
  logic        retry_tready;
  logic        retry_tlast;
  logic        retry_sts_fail;
  logic [ 7:0] retry_sts_corrected;
  logic [ 7:0] retry_sts_k_total;
  logic [ 3:0] retry_sts_iterations;
  logic [ 7:0] retry_sts_trials;
  logic [15:0] retry_sts_seq;
  logic        retry_sts_overrun_before;
  logic        retry_evt_overrun;
  logic        retry_evt_protocol;
  logic [ 7:0] retry_paddr = '0;
  logic        retry_psel = 1'b0;
  logic        retry_penable = 1'b0;
  logic        retry_pwrite = 1'b0;
  logic [31:0] retry_pwdata = '0;
  logic [ 3:0] retry_pstrb = '0;
  logic [ 2:0] retry_pprot = '0;
  logic [31:0] retry_prdata;
  logic        retry_pready;
  logic        retry_pslverr;
  longint      retry_reset_from = 0;
  longint      retry_reset_until = 4;
  longint      retry_stall_from = NEVER;
  longint      retry_stall_until = NEVER;

  always begin
    retry_rst_n  <= !(cycle >= retry_reset_from && cycle < retry_reset_until);
    retry_tready <= !(cycle >= retry_stall_from && cycle < retry_stall_until);
    @(posedge clk);
  end

  tcr_retry_top u_retry (
      .clk               (clk),
      .rst_n             (retry_rst_n),
      .s_sym_valid       (tap_valid),
      .s_sym_value       (tap_value),
      .s_sym_score       (tap_score),
      .s_sym_cand        (tap_cand),
      .s_sym_first       (tap_first),
      .s_sym_last        (tap_last),
      .s_sym_abort       (tap_abort),
      .s_sym_seq         (tap_seq),
      .s_sym_cap         (tap_cap),
      .m_axis_tdata      (retry_tdata),
      .m_axis_tvalid     (retry_tvalid),
      .m_axis_tready     (retry_tready),
      .m_axis_tlast      (retry_tlast),
      .sts_fail          (retry_sts_fail),
      .sts_corrected     (retry_sts_corrected),
      .sts_k_total       (retry_sts_k_total),
      .sts_iterations    (retry_sts_iterations),
      .sts_trials        (retry_sts_trials),
      .sts_seq           (retry_sts_seq),
      .sts_overrun_before(retry_sts_overrun_before),
      .evt_overrun       (retry_evt_overrun),
      .evt_protocol      (retry_evt_protocol),
      .paddr             (retry_paddr),
      .psel              (retry_psel),
      .penable           (retry_penable),
      .pwrite            (retry_pwrite),
      .pwdata            (retry_pwdata),
      .pstrb             (retry_pstrb),
      .pprot             (retry_pprot),
      .prdata            (retry_prdata),
      .pready            (retry_pready),
      .pslverr           (retry_pslverr)
  );
`endif

  // SCOREBOARD STATE
  // With the timing loop open (off, or frozen from the read start) the read
  // geometry gives D and c(k_last) exactly. With the loop closed it gives the
  // track bit that D must decide, and c(k_last) to within one cycle.
  typedef struct {
    int sector;  // track sector
    bit clean;  // bytes must equal the written data
    bit exact;  // timing loop open
    longint last_tap;  // c(k_last) from the read geometry
    longint first_bit;  // D, if exact
    real first_sample;  // ADC sample of the track bit that bit D decides
    real bit_period;  // ADC samples per written bit
  } expect_t;

  typedef struct {
    int seq;
    int sector;
    bit fail;
    int corrected;
    int erasures;
    bit overrun_before;
    longint first_cycle;
    longint tlast_cycle;
    longint first_bit;
    longint last_tap;  // c(k_last) of the twin
  } delivered_t;

  typedef logic [8*SECTOR_BYTES-1:0] sector_data_t;  // byte i in bits [8i+7:8i]

  expect_t expect_by_seq[int];
  delivered_t delivered[$];
  sector_data_t delivered_data[$];  // bytes of each delivered sector, as output
  sector_data_t packet_data;

  bit in_packet;
  bit packet_predicted;
  bit packet_registered;
  expect_t packet_expect;
  int beat;
  int packet_mismatches;
  bit packet_status_bad;
  longint last_tlast_cycle = -NEVER;
  longint late_reported_for = -1;
  int exp_seq;
  bit exp_fail;
  int exp_corrected;
  int exp_erasures;
  bit exp_overrun_before;
  longint exp_first_bit;
  longint exp_last_tap;
  longint packet_first_cycle;
  int lists_compared_for = -1;  // mark whose erasure lists were last compared

  // Event counts since the last reset, as the twin keeps them, and since
  // cycle 0. The twin counts an event when it frames the bits, which is
  // earlier than the pulse, so counts may differ for event_slack cycles.
  int dut_events[EVENTS];
  int all_events[EVENTS];
  longint last_event_at[EVENTS];
  int twin_events[EVENTS];
  longint diverged_since[EVENTS];
  longint longest_divergence;
  bit divergence_reported[EVENTS];
  longint cnt_delivered;
  longint cnt_failed;
  longint cnt_corrected;
  longint cnt_erasures;
  longint cnt_timeout;
  longint cnt_overrun;
  longint cnt_abort;
  bit [EVENTS-1:0] sticky_expected;
  longint apb_done_cycle;
  bit was_active;
  int beats_at_reset;  // beats accepted in the open packet when reset came

  // OUTPUT CHECKS
  // Written data is expected only of a sector that passes. A failed sector
  // keeps failed interleaves as received but may carry a miscorrection in
  // the others, which only the twin predicts.
  function automatic bit written_expected();
    return packet_registered && packet_expect.clean && !exp_fail;
  endfunction

  function automatic void receiver_reset();
    in_packet = 1'b0;
    beat = 0;
    last_tlast_cycle = -NEVER;
    late_reported_for = -1;
    cnt_delivered = 0;
    cnt_failed = 0;
    cnt_corrected = 0;
    cnt_erasures = 0;
    cnt_timeout = 0;
    cnt_overrun = 0;
    cnt_abort = 0;
    sticky_expected = '0;
    for (int kind = 0; kind < EVENTS; kind++) dut_events[kind] = 0;
  endfunction

  function automatic longint expected_first_cycle();
    longint earliest = tcr_twin_first_beat_cycle();
    return last_tlast_cycle < earliest ? earliest : last_tlast_cycle + 1;
  endfunction

  function automatic void start_packet();
    in_packet = 1'b1;
    beat = 0;
    packet_mismatches = 0;
    packet_status_bad = 1'b0;
    packet_first_cycle = cycle;
    packet_registered = 1'b0;
    if (tcr_twin_pending() == 0) begin
      packet_predicted = 1'b0;
      fail($sformatf("sector seq %0d output with no predicted sector", sts_seq));
      return;
    end
    packet_predicted = 1'b1;
    if (cycle != expected_first_cycle())
      fail($sformatf("first beat of seq %0d in cycle %0d, expected %0d (twin %0d, previous tlast %s)",
                     sts_seq, cycle, expected_first_cycle(), tcr_twin_first_beat_cycle(),
                     last_tlast_cycle < 0 ? "none" : $sformatf("%0d", last_tlast_cycle)));
    exp_seq = tcr_twin_seq();
    exp_fail = tcr_twin_fail() != 0;
    exp_corrected = tcr_twin_corrected();
    exp_erasures = tcr_twin_erasures();
    exp_overrun_before = tcr_twin_overrun_before() != 0;
    exp_first_bit = tcr_twin_first_bit();
    exp_last_tap = tcr_twin_last_tap_cycle();
    if (expect_by_seq.exists(exp_seq)) begin
      longint from_geometry;
      real slip;
      packet_registered = 1'b1;
      packet_expect = expect_by_seq[exp_seq];
      from_geometry = exp_last_tap + LATENCY;
      if (last_tlast_cycle >= from_geometry) from_geometry = last_tlast_cycle + 1;
      if (tcr_twin_first_beat_cycle() != from_geometry)
        fail($sformatf("seq %0d: twin first beat %0d, its c(k_last) gives %0d", exp_seq,
                       tcr_twin_first_beat_cycle(), from_geometry));
      if (packet_expect.exact ? exp_last_tap != packet_expect.last_tap :
          exp_last_tap < packet_expect.last_tap - 1 || exp_last_tap > packet_expect.last_tap + 1)
        fail($sformatf("seq %0d: twin c(k_last) %0d, read geometry gives %0d%s", exp_seq, exp_last_tap,
                       packet_expect.last_tap, packet_expect.exact ? "" : " +/- 1"));
      if (packet_expect.exact && exp_first_bit != packet_expect.first_bit)
        fail($sformatf("seq %0d: twin D %0d, track gives %0d", exp_seq, exp_first_bit,
                       packet_expect.first_bit));
      slip = (tcr_twin_sector_first_sample(exp_seq) - packet_expect.first_sample) / packet_expect.bit_period;
      if (slip < -0.5 || slip > 0.5)
        fail($sformatf("seq %0d: twin D %0d interpolated %0.2f bits from the track's first data bit",
                       exp_seq, exp_first_bit, slip));
    end
  endfunction

  function automatic void check_status();
    if (packet_status_bad) return;
    if (sts_seq !== 16'(exp_seq) || sts_fail !== exp_fail || sts_corrected !== 8'(exp_corrected) ||
        sts_erasures !== 8'(exp_erasures) || sts_overrun_before !== exp_overrun_before) begin
      packet_status_bad = 1'b1;
      fail($sformatf("beat %0d status seq %0d fail %0d corrected %0d erasures %0d overrun_before %0d, twin %0d %0d %0d %0d %0d",
                     beat, sts_seq, sts_fail, sts_corrected, sts_erasures, sts_overrun_before,
                     exp_seq, exp_fail, exp_corrected, exp_erasures, exp_overrun_before));
    end
  endfunction

  function automatic void accept_beat();
    if (packet_predicted) begin
      check_status();
      packet_data[64*beat+:64] = m_axis_tdata;
      for (int i = 0; i < 8; i++) begin
        int index = 8 * beat + i;
        int got = int'(m_axis_tdata[8*i+:8]);
        int twin_value = tcr_twin_byte(index);
        bit bad = got != twin_value;
        int written = written_expected() ? tcr_chan_user_byte(packet_expect.sector, index) : 0;
        if (written_expected()) bad |= got != written;
        if (bad) begin
          packet_mismatches++;
          if (packet_mismatches <= 4)
            fail($sformatf("seq %0d byte %0d is %02x, twin %02x%s", exp_seq, index, got, twin_value,
                           written_expected() ? $sformatf(", written %02x", written) : ""));
        end
      end
    end
    if (m_axis_tlast !== (beat == SECTOR_BEATS - 1))
      fail($sformatf("tlast %0d on beat %0d", m_axis_tlast, beat));
    if (m_axis_tlast === 1'b1 || beat == SECTOR_BEATS - 1) end_packet();
    else beat++;
  endfunction

  function automatic void end_packet();
    delivered_t entry;
    entry.seq = int'(sts_seq);
    entry.fail = sts_fail;
    entry.corrected = int'(sts_corrected);
    entry.erasures = int'(sts_erasures);
    entry.tlast_cycle = cycle;
    entry.overrun_before = sts_overrun_before;
    entry.first_cycle = packet_first_cycle;
    entry.first_bit = packet_predicted ? exp_first_bit : -1;
    entry.last_tap = packet_predicted ? exp_last_tap : -1;
    entry.sector = packet_registered ? packet_expect.sector : -1;
    delivered.push_back(entry);
    delivered_data.push_back(packet_data);
    $display("cycle %0d: seq %0d delivered, first beat %0d, fail %0d, corrected %0d, erasures %0d, overrun_before %0d, %s",
             cycle, entry.seq, entry.first_cycle, entry.fail, entry.corrected, sts_erasures, entry.overrun_before,
             !packet_predicted ? "not predicted" : written_expected() ?
             "checked against the twin and the written data" : "checked against the twin");
    if (packet_mismatches > 4) fail($sformatf("seq %0d: %0d bytes differ", exp_seq, packet_mismatches));
`ifndef TCR_GATE_LEVEL
    if (packet_predicted && lists_compared_for != exp_seq)
      fail($sformatf("seq %0d delivered with no erasure list handoff seen", exp_seq));
`endif
    if (packet_predicted) tcr_twin_pop();
    cnt_delivered++;
    cnt_failed += longint'(sts_fail);
    cnt_corrected += longint'(sts_corrected);
    cnt_erasures += longint'(sts_erasures);
    last_tlast_cycle = cycle;
    in_packet = 1'b0;
    beat = 0;
  endfunction

  function automatic void score_output();
    if (!in_packet) begin
      if (m_axis_tvalid === 1'b1) start_packet();
      else if (tcr_twin_pending() != 0 && cycle >= expected_first_cycle() &&
               late_reported_for != tcr_twin_first_beat_cycle()) begin
        late_reported_for = tcr_twin_first_beat_cycle();
        fail($sformatf("first beat of seq %0d due in cycle %0d, tvalid low", tcr_twin_seq(),
                       expected_first_cycle()));
      end
    end
    if (in_packet && m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) accept_beat();
  endfunction

  function automatic void count_events();
    logic [EVENTS-1:0] pulses;
    pulses = {evt_zone_error, evt_overrun, evt_abort, evt_sector_end, evt_sync_timeout, evt_sync_found};
    for (int kind = 0; kind < EVENTS; kind++) begin
      if (pulses[kind] === 1'b1) begin
        dut_events[kind]++;
        all_events[kind]++;
        last_event_at[kind] = cycle;
        sticky_expected[kind] = 1'b1;
      end
    end
    cnt_timeout += longint'(pulses[EV_SYNC_TIMEOUT] === 1'b1);
    cnt_overrun += longint'(pulses[EV_OVERRUN] === 1'b1);
    cnt_abort += longint'(pulses[EV_ABORT] === 1'b1);
  endfunction

  function automatic void compare_events();
    for (int kind = 0; kind < EVENTS; kind++) begin
      twin_events[kind] = tcr_twin_event_count(kind);
      if (twin_events[kind] == dut_events[kind]) begin
        if (diverged_since[kind] >= 0 && cycle - diverged_since[kind] > longest_divergence)
          longest_divergence = cycle - diverged_since[kind];
        diverged_since[kind] = -1;
      end else begin
        if (diverged_since[kind] < 0) diverged_since[kind] = cycle;
        if (cycle - diverged_since[kind] >= longint'(event_slack) && !divergence_reported[kind]) begin
          divergence_reported[kind] = 1'b1;
          fail($sformatf("%s events: %0d seen, twin %0d since cycle %0d", event_name(kind),
                         dut_events[kind], twin_events[kind], diverged_since[kind]));
        end
      end
    end
  endfunction

  // ERASURE LIST PROBE
  // The lists are taken from the modulation decoder's handoff to the RS
  // decoder and compared, as sets, with the twin's lists of the same sector
  // once its prediction is at the head of the queue. A handoff belongs to the
  // latest sector that the twin has framed, because the twin frames a sector
  // before the design hands it off and the next one thousands of cycles later.
  typedef struct {
    int count[INTERLEAVES];
    int index[INTERLEAVES][ERASE_LIMIT];
  } erasure_lists_t;

  erasure_lists_t handed_off[int];  // by mark count since reset
  int last_handoff_mark = -1;
  int lists_compared;
  int lists_skipped;  // dropped sectors, which the twin never predicts

  function automatic void lists_reset();
    handed_off.delete();
    last_handoff_mark = -1;
    lists_compared_for = -1;
  endfunction

  function automatic void capture_lists();
    erasure_lists_t lists;
    int marks = tcr_twin_event_count(EV_SYNC_FOUND);
    int mark = -1;
    for (int m = marks - 1; m >= 0 && m >= marks - 4; m--)
      if (tcr_twin_sector_last_tap(m) >= 0) begin
        mark = m;
        break;
      end
    if (mark < 0 || mark <= last_handoff_mark) begin
      fail($sformatf("erasure lists handed off with no new sector framed by the twin (last handoff mark %0d)",
                     last_handoff_mark));
      return;
    end
`ifndef TCR_GATE_LEVEL
    for (int i = 0; i < INTERLEAVES; i++) begin
      lists.count[i] = int'(u_dut.sym_bus.erase_count[i]);
      for (int e = 0; e < ERASE_LIMIT; e++) lists.index[i][e] = int'(u_dut.sym_bus.erase_pos[i][e]);
    end
`endif
    handed_off[mark] = lists;
    last_handoff_mark = mark;
  endfunction

  function automatic string list_text(int values[$]);
    string text = "";
    foreach (values[e]) begin
      if (e == 12) return {text, " ..."};
      text = {text, e == 0 ? "" : " ", $sformatf("%0d", values[e])};
    end
    return text;
  endfunction

  function automatic void compare_lists();
    int mark;
    erasure_lists_t lists;
    if (tcr_twin_pending() == 0) return;
    mark = tcr_twin_seq();
    if (mark == lists_compared_for) return;
    while (handed_off.first(mark) != 0 && mark < tcr_twin_seq()) begin
      handed_off.delete(mark);
      lists_skipped++;
    end
    mark = tcr_twin_seq();
    if (!handed_off.exists(mark)) return;
    lists = handed_off[mark];
    handed_off.delete(mark);
    lists_compared_for = mark;
    lists_compared++;
    for (int i = 0; i < INTERLEAVES; i++) begin
      int seen[$];
      int predicted[$];
      bit same;
      for (int e = 0; e < lists.count[i] && e < ERASE_LIMIT; e++) seen.push_back(lists.index[i][e]);
      seen.sort();
      for (int e = 0; e < tcr_twin_erasure_count(i); e++) predicted.push_back(tcr_twin_erasure_index(i, e));
      same = lists.count[i] == predicted.size() && seen.size() == predicted.size();
      foreach (predicted[e]) if (same && seen[e] != predicted[e]) same = 1'b0;
      if (!same)
        fail($sformatf("seq %0d interleave %0d erasure list (%0d): %s, twin (%0d): %s", mark, i, lists.count[i],
                       list_text(seen), predicted.size(), list_text(predicted)));
    end
  endfunction

  // DETECTOR PROBE
  // Words on det_bus are paired in order with the twin's words of the same
  // read. Each decision is placed on the track through the sample at which
  // the twin interpolated its read bit, less the equalizer delay, so the
  // count needs neither a found mark nor a loop that never slips.
  typedef struct {
    int read;
    longint word;
    logic [7:0] nrz;
    longint track[8];  // track bit that each lane decides, -1 if unknown
  } det_word_t;

  typedef struct {
    longint first;
    longint last;
  } bit_range_t;

  localparam int DET_REPORTS = 4;
  localparam int DET_GAP_SECTORS = 16;  // det_mark_gap

  bit det_probe_on;
  int det_probe_delay;
  bit_range_t det_fields[$];  // data fields in track order
  longint det_field_bits[];
  longint det_field_errors[];
  det_word_t det_from_design[$];
  det_word_t det_from_twin[$];
  int det_design_read = -1;
  longint det_design_word;
  int det_twin_read = -1;
  longint det_twin_start = -1;
  longint det_twin_word;
  int det_field_at;
  longint det_words_compared;
  longint det_words_differ;
  longint det_decisions_differ;
  longint det_unplaced;
  bit det_start_in;  // back-to-back start word at the detector input in the last cycle
  int det_gap_starts;

  function automatic void det_probe_start(int delay);
    det_field_bits = new[det_fields.size()];
    det_field_errors = new[det_fields.size()];
    foreach (det_field_bits[i]) begin
      det_field_bits[i] = 0;
      det_field_errors[i] = 0;
    end
    det_probe_delay = delay;
    det_start_in = 1'b0;
    det_gap_starts = 0;
    det_probe_on = 1'b1;
  endfunction

  function automatic void det_take_design();
`ifndef TCR_GATE_LEVEL
    det_word_t entry;
    if (det_start_in && u_dut.eq_bus.valid !== 1'b1) det_gap_starts++;
    det_start_in = u_dut.eq_bus.valid === 1'b1 && u_dut.eq_bus.sector_start === 1'b1 &&
        u_dut.eq_bus.read_start !== 1'b1;
    if (u_dut.det_bus.valid !== 1'b1) return;
    if (u_dut.det_bus.read_start === 1'b1) begin
      det_design_read++;
      det_design_word = 0;
    end
    entry.read = det_design_read;
    entry.word = det_design_word++;
    entry.nrz = u_dut.det_bus.nrz;
    det_from_design.push_back(entry);
`endif
  endfunction

  function automatic void det_take_twin();
    longint start = tcr_twin_read_start();
    longint words = tcr_twin_det_words();
    real origin = tcr_chan_bit_sample(0);
    real period = tcr_chan_bit_sample(1) - origin;
    if (start != det_twin_start) begin
      det_twin_start = start;
      det_twin_word = 0;
    end
    for (; det_twin_word < words; det_twin_word++) begin
      det_word_t entry;
      int nrz = tcr_twin_det_nrz(det_twin_word);
      if (det_twin_word == 0) det_twin_read++;
      if (nrz < 0) fail($sformatf("twin word %0d left its ring before the probe read it", det_twin_word));
      entry.read = det_twin_read;
      entry.word = det_twin_word;
      entry.nrz = 8'(nrz);
      for (int lane = 0; lane < 8; lane++) begin
        real at = tcr_twin_read_bit_sample(8 * det_twin_word + longint'(lane));
        entry.track[lane] = at < 0.0 ? -1 : longint'($floor((at - origin) / period + 0.5)) - longint'(det_probe_delay);
      end
      det_from_twin.push_back(entry);
    end
  endfunction

  function automatic void det_score(longint track_bit, logic decision);
    if (track_bit < 0) begin
      det_unplaced++;
      return;
    end
    while (det_field_at < det_fields.size() && track_bit > det_fields[det_field_at].last) det_field_at++;
    if (det_field_at >= det_fields.size() || track_bit < det_fields[det_field_at].first) return;
    det_field_bits[det_field_at]++;
    if (decision !== 1'(tcr_chan_track_level(track_bit))) det_field_errors[det_field_at]++;
  endfunction

  function automatic void det_compare();
    while (det_from_design.size() != 0 && det_from_twin.size() != 0) begin
      det_word_t probed = det_from_design.pop_front();
      det_word_t predicted = det_from_twin.pop_front();
      logic [7:0] differ = probed.nrz ^ predicted.nrz;
      if (probed.read != predicted.read || probed.word != predicted.word) begin
        fail($sformatf("detector word %0d of read %0d paired with the twin's word %0d of read %0d", probed.word,
                       probed.read, predicted.word, predicted.read));
        continue;
      end
      det_words_compared++;
      if (differ != '0) begin
        det_words_differ++;
        det_decisions_differ += $countones(differ);
        if (det_words_differ <= DET_REPORTS)
          fail($sformatf("detector word %0d of read %0d decides %08b, twin %08b", probed.word, probed.read,
                         probed.nrz, predicted.nrz));
      end
      if (predicted.word == 0) det_field_at = 0;
      for (int lane = 0; lane < 8; lane++) det_score(predicted.track[lane], probed.nrz[lane]);
    end
  endfunction

  // SOFT SYMBOL TAP
  // Every tap output must be 0 in the cycle after one with TAP_CTRL.enable
  // clear, in every test. While a test keeps them, the sectors seen on the
  // tap are compared symbol by symbol with the twin's sector of the same
  // sequence number once it is at the head of the twin's queue.
  typedef struct {
    int seq;
    int cap;
    int value[SECTOR_SYMBOLS];
    int score[SECTOR_SYMBOLS];
    bit cand[SECTOR_SYMBOLS];
  } tap_sector_t;

  bit tap_enable_reg;  // TAP_CTRL.enable in this cycle
  bit tap_enable_before = 1'b1;  // in the previous cycle, unknown before cycle 0
  bit tap_quiet_reported;
  bit keep_tap;
  bit tap_open;
  int tap_count;
  tap_sector_t tap_current;
  tap_sector_t tap_done[int];  // by sequence number
  int tap_sectors_seen;
  int tap_sectors_compared;
  int tap_aborts;
  int tap_symbols;

  function automatic void tap_reset();
    tap_open = 1'b0;
    tap_count = 0;
    tap_done.delete();
  endfunction

  function automatic void tap_check_quiet();
    logic [40:0] outputs = {tap_valid, tap_value, tap_score, tap_cand, tap_first, tap_last, tap_abort, tap_seq, tap_cap};
    if (!tap_enable_before && outputs !== '0 && !tap_quiet_reported) begin
      tap_quiet_reported = 1'b1;
      fail($sformatf("tap outputs 0x%011x with TAP_CTRL.enable clear in the cycle before", outputs));
    end
  endfunction

  function automatic void tap_sample();
    if (tap_abort === 1'b1) begin
      tap_aborts++;
      if (tap_valid === 1'b1) fail("tap_abort with a symbol");
      tap_open = 1'b0;
    end
    if (tap_valid !== 1'b1) return;
    tap_symbols++;
    if (tap_first === 1'b1) begin
      if (tap_open) fail($sformatf("tap_first after %0d symbols of seq %0d", tap_count, tap_current.seq));
      tap_open = 1'b1;
      tap_count = 0;
      tap_current.seq = int'(tap_seq);
      tap_current.cap = int'(tap_cap);
    end else if (!tap_open) begin
      fail("tap symbol outside a sector");
      return;
    end
    if (int'(tap_seq) != tap_current.seq || int'(tap_cap) != tap_current.cap)
      fail($sformatf("tap symbol %0d of seq %0d carries seq %0d cap %0d, the sector started with cap %0d", tap_count,
                     tap_current.seq, tap_seq, tap_cap, tap_current.cap));
    if (tap_last !== (tap_count == SECTOR_SYMBOLS - 1))
      fail($sformatf("tap_last %0d on symbol %0d of seq %0d", tap_last, tap_count, tap_current.seq));
    if (tap_count < SECTOR_SYMBOLS) begin
      tap_current.value[tap_count] = int'(tap_value);
      tap_current.score[tap_count] = int'(tap_score);
      tap_current.cand[tap_count] = tap_cand;
    end
    tap_count++;
    if (tap_count == SECTOR_SYMBOLS) begin
      tap_open = 1'b0;
      tap_sectors_seen++;
      if (keep_tap) tap_done[tap_current.seq] = tap_current;
    end
  endfunction

  function automatic void tap_compare();
    int seq;
    int cap;
    int bad = 0;
    tap_sector_t sector;
    if (tap_done.size() == 0 || tcr_twin_pending() == 0) return;
    seq = tcr_twin_seq() & SEQ_MASK;
    if (!tap_done.exists(seq)) return;
    sector = tap_done[seq];
    tap_done.delete(seq);
    tap_sectors_compared++;
    cap = (tcr_twin_erase_cfg() >> 8) & 'h3F;
    if (cap > ERASE_LIMIT) cap = ERASE_LIMIT;
    if (sector.cap != cap) fail($sformatf("tap seq %0d cap %0d, twin %0d", seq, sector.cap, cap));
    for (int p = 0; p < SECTOR_SYMBOLS; p++) begin
      int value = tcr_twin_received_symbol(p);
      int score = tcr_twin_symbol_score(p);
      int cand = tcr_twin_symbol_candidate(p);
      if (sector.value[p] != value || sector.score[p] != score || int'(sector.cand[p]) != cand) begin
        bad++;
        if (bad <= 4)
          fail($sformatf("tap seq %0d symbol %0d value %0d score %0d cand %0d, twin %0d %0d %0d", seq, p,
                         sector.value[p], sector.score[p], sector.cand[p], value, score, cand));
      end
    end
    if (bad > 4) fail($sformatf("tap seq %0d: %0d symbols differ from the twin", seq, bad));
  endfunction

  // The enable acts on the tap register in the cycle after the write.
  function automatic void tap_follow_enable(bit active, bit write);
    tap_enable_before = active && tap_enable_reg;
    if (!active) tap_enable_reg = 1'b0;
    else if (write && paddr == REG_TAP_CTRL && pslverr !== 1'b1 && pstrb[0] === 1'b1) tap_enable_reg = pwdata[0];
  endfunction

  // CYCLE MONITOR
  // Samples the ports at the falling edge, when every input of the cycle has
  // been driven and every output has settled, and steps the twin once.
  function automatic void sample_cycle();
    bit active = rst_n === 1'b1;
    bit tlast_accepted = active && m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1 && m_axis_tlast === 1'b1;
    bit apb_done = psel === 1'b1 && penable === 1'b1 && pready === 1'b1;
    bit apb_write = apb_done && pwrite === 1'b1;
    if (active) begin
      // The netlist has no list handoff to probe, so the lists are compared on the RTL only.
`ifndef TCR_GATE_LEVEL
      if (u_dut.sym_bus.sector_done === 1'b1) capture_lists();
      compare_lists();
`endif
      score_output();
      count_events();
      if (det_probe_on) det_take_design();
      tap_sample();
      tap_compare();
    end
    tap_check_quiet();
    tap_follow_enable(active, apb_write);
    if (apb_done) apb_done_cycle = cycle;
    tcr_twin_cycle(int'(active), longint'(adc_data), int'(read_gate === 1'b1), int'(zone_sel),
                   int'(apb_write), int'(paddr), pwdata, int'(pstrb), int'(pslverr === 1'b1),
                   int'(tlast_accepted), int'(evt_sync_found === 1'b1));
    if (det_probe_on && active) begin
      det_take_twin();
      det_compare();
    end
    if (!active && was_active) beats_at_reset = in_packet ? beat : 0;
    if (!active) begin
      receiver_reset();
      lists_reset();
      tap_reset();
    end
    was_active = active;
    compare_events();
    if (cycle >= max_cycles)
      $fatal(1, "watchdog: test %s still at step '%s' after %0d cycles", test_name, step, cycle);
  endfunction

  always @(negedge clk) begin
    sample_cycle();
    cycle++;
    ->cycle_done;
  end

  // TEST ENVIRONMENT
  // Timed helpers and tests live in a class so that each one is a single
  // function in the simulator rather than being inlined at every call.
  class test_env;

    // CYCLE HELPERS
    task automatic tick(int count = 1);
      repeat (count) @(posedge clk);
    endtask

    task automatic wait_until_cycle(longint at);
      while (cycle < at) @(posedge clk);
    endtask

    task automatic wait_event_count(int kind, int count, longint limit, string what);
      longint give_up = cycle + limit;
      while (all_events[kind] < count) begin
        if (cycle >= give_up)
          $fatal(1, "watchdog: %s, %0d %s events after %0d cycles, waiting for %0d", what,
                 all_events[kind], event_name(kind), limit, count);
        @(posedge clk);
      end
    endtask

    // APB MASTER
    // Called right after a rising edge; the setup phase is the cycle just
    // started, and the task returns at the start of the cycle after completion,
    // so back-to-back calls leave no idle cycle.
    task automatic apb_access(input bit write, input logic [13:0] address, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [31:0] read_data,
                              output bit error);
      longint started = cycle;
      psel <= 1'b1;
      penable <= 1'b0;
      pwrite <= write;
      paddr <= address;
      pwdata <= write ? data : 32'(bus_rng.next());
      pstrb <= write ? strobe : 4'h0;
      pprot <= 3'(bus_rng.next());
      @(posedge clk);
      penable <= 1'b1;
      do begin
        @(cycle_done);
        if (cycle - started > longint'(APB_WAIT_LIMIT))
          $fatal(1, "watchdog: APB %s of 0x%03x not complete after %0d cycles (step '%s')",
                 write ? "write" : "read", address, APB_WAIT_LIMIT, step);
      end while (pready !== 1'b1);
      read_data = prdata;
      error = pslverr === 1'b1;
      @(posedge clk);
      psel <= 1'b0;
      penable <= 1'b0;
    endtask

    task automatic reg_write(logic [13:0] address, logic [31:0] data, logic [3:0] strobe = 4'hF,
                             bit expect_error = 1'b0);
      logic [31:0] ignored;
      bit error;
      apb_access(1'b1, address, data, strobe, ignored, error);
      if (error != expect_error)
        fail($sformatf("write of 0x%08x to 0x%03x: pslverr %0d, expected %0d", data, address, error,
                       expect_error));
    endtask

    task automatic reg_read(logic [13:0] address, output logic [31:0] data, input bit expect_error = 1'b0);
      bit error;
      apb_access(1'b0, address, 32'h0, 4'h0, data, error);
      if (error != expect_error)
        fail($sformatf("read of 0x%03x: pslverr %0d, expected %0d", address, error, expect_error));
    endtask

    task automatic reg_check(logic [13:0] address, logic [31:0] expected, string what);
      logic [31:0] data;
      reg_read(address, data);
      if (data !== expected) fail($sformatf("%s (0x%03x) reads 0x%08x, expected 0x%08x", what, address, data, expected));
    endtask

    // ZONE TABLE
    zone_image_t case_d20;
    zone_image_t case_d24;
    int delay_d20;
    int delay_d24;
    zone_image_t shadow_image[16];
    logic [15:0] zone_valid_bits;
    int zone_delay[16];  // equalizer delay of the case each zone holds

    // The case file states the equalizer delay in its comments: decision k
    // is the level of the bit interpolated as bit k - delay.
    task automatic load_case(string name, output zone_image_t image, output int delay);
      zone_word_t words[4];
      string path = {case_dir, "/zone_", name, ".hex"};
      string line;
      int file;
      $readmemh(path, words);
      for (int w = 0; w < 4; w++)
        if ($isunknown(words[w])) $fatal(1, "zone case %s: word %0d missing", path, w);
      image = {words[3], words[2], words[1], words[0]};
      delay = 0;
      file = $fopen(path, "r");
      while ($fgets(line, file) > 0)
        if ($sscanf(line, "// Equalizer delay %d bits", delay) == 1) break;
      $fclose(file);
    endtask

    function automatic longint zone_omega(zone_image_t image);
      return longint'(image[FLD_OMEGA+:FLD_OMEGA_W]);
    endfunction

    function automatic zone_image_t with_phase(zone_image_t image, longint phase);
      image[FLD_START_PHASE+:FLD_START_PHASE_W] = phase[23:0];
      return image;
    endfunction

    task automatic write_zone_dword(int zone, int index, zone_image_t image, bit expect_error = 1'b0);
      reg_write(zone_addr(REG_ZONE_SHADOW, zone, index / 8, index % 8), image[32*index+:32], 4'hF,
                expect_error);
      if (!expect_error) shadow_image[zone][32*index+:32] = image[32*index+:32];
    endtask

    task automatic wait_commit_clear(int zone);
      logic [31:0] pending;
      longint give_up = cycle + 400;
      do begin
        reg_read(REG_ZONE_COMMIT, pending);
        if (cycle > give_up) $fatal(1, "watchdog: commit of zone %0d still pending (step '%s')", zone, step);
      end while (pending[zone]);
    endtask

    // Writes only the dwords that differ, commits and waits for the copy.
    task automatic set_zone(int zone, zone_image_t image);
      bit changed = 1'b0;
      for (int index = 0; index < 32; index++) begin
        if (shadow_image[zone][32*index+:32] !== image[32*index+:32]) begin
          write_zone_dword(zone, index, image);
          changed = 1'b1;
        end
      end
      if (changed) begin
        reg_write(REG_ZONE_COMMIT, 32'(1) << zone);
        wait_commit_clear(zone);
      end
    endtask

    task automatic set_zone_valid(logic [15:0] bits);
      reg_write(REG_ZONE_VALID, {16'h0, bits});
      zone_valid_bits = bits;
    endtask

    // Table state after a reset: the clear leaves every word zero.
    function automatic void forget_zones();
      for (int zone = 0; zone < 16; zone++) shadow_image[zone] = '0;
      zone_valid_bits = '0;
    endfunction

    task automatic wait_init_done();
      logic [31:0] status;
      longint give_up = cycle + 400;
      do begin
        reg_read(REG_STATUS, status);
        if (cycle > give_up) $fatal(1, "watchdog: STATUS.init_done not set (step '%s')", step);
      end while (!status[0]);
    endtask

    // Zones 0 and 1 hold the d20 and d24 cases at the read phase of the test.
    longint omega_q;
    longint phase_q;

    task automatic setup_zones();
      set_zone(0, with_phase(case_d20, phase_q));
      set_zone(1, with_phase(case_d24, phase_q));
      set_zone_valid(16'h0003);
    endtask

    // READS
    typedef struct {
      longint rise;
      longint first_track_bit;  // track bit of read bit 0
      longint phase;  // Q0.24
      longint omega;  // Q2.24
      int zone;
      bit open_loop;  // timing loop off or frozen from the rise
      real step;  // ADC samples per written bit
    } read_t;

    read_t current_read;
    int laid[$];

    // CHANNEL AND LOOP SETTINGS
    real channel_ppm = 0.0;
    logic [31:0] loop_cfg_value = '0;
    longint splice_bit = NEVER;  // first track bit of the second rendering
    real splice_shift = 0.0;  // its shift in ADC samples

    task automatic set_loop_cfg(logic [31:0] value);
      reg_write(REG_LOOP_CFG, value);
      loop_cfg_value = value;
    endtask

    // Absolute ADC sample of a track bit's centre as the read sees it.
    function automatic real track_sample(longint track_bit);
      return tcr_chan_bit_sample(track_bit) - 8.0 * real'(adc_shift) +
          (track_bit >= splice_bit ? splice_shift : 0.0);
    endfunction

    // Last-tap cycle of the read bit that sits on a track bit with the loop
    // locked to the bit centres.
    function automatic longint track_last_tap(longint track_bit);
      return (longint'($floor(track_sample(track_bit))) + 4) >>> 3;
    endfunction

    function automatic longint last_tap_cycle(read_t geometry, longint read_bit);
      longint position = geometry.phase + read_bit * geometry.omega;
      return geometry.rise + START_DELAY + (((position >>> 24) + 4) >>> 3);
    endfunction

    // Read bit of a track bit, as the detector decides it.
    function automatic longint read_bit(read_t geometry, longint track_bit, int zone);
      return track_bit - geometry.first_track_bit + longint'(zone_delay[zone]);
    endfunction

    // c(k_last) of a sector: exact with the loop open, else to within a cycle.
    function automatic longint data_end_cycle(read_t geometry, int sector, int zone = -1);
      if (zone < 0) zone = geometry.zone;
      if (geometry.open_loop)
        return last_tap_cycle(geometry, read_bit(geometry, tcr_chan_sector_bit(sector, 3), zone));
      return track_last_tap(tcr_chan_sector_bit(sector, 3) + longint'(zone_delay[zone]));
    endfunction

    // Exact c(k_last) of the sector with the given mark count, from the twin
    // once the sector is framed or its last bit is a few cycles ahead. Returns
    // at least two cycles ahead when called before the estimate.
    task automatic data_end_exact(int sector, int mark, output longint at, input int zone = -1);
      longint give_up = data_end_cycle(current_read, sector, zone) + 64;
      longint last_bit;
      wait_until_cycle(data_end_cycle(current_read, sector, zone) - 16);
      while (tcr_twin_event_count(EV_SYNC_FOUND) <= mark) begin
        if (cycle > give_up) $fatal(1, "watchdog: no mark %0d for sector %0d (step '%s')", mark, sector, step);
        @(posedge clk);
      end
      last_bit = tcr_twin_sector_first_bit(mark) + FIELD_BITS - 1;
      forever begin
        at = tcr_twin_sector_last_tap(mark);
        if (at < 0) at = tcr_twin_bit_cycle(last_bit);
        if (at >= 0) return;
        if (cycle > give_up) $fatal(1, "watchdog: c(k_last) of mark %0d never known (step '%s')", mark, step);
        @(posedge clk);
      end
    endtask

    // Appends sectors with gaps drawn between gap_low and gap_high bits; laid
    // holds their ids. A quiet end puts that many bits without a transition
    // ahead of each random gap.
    task automatic lay_sectors(int count, int gap_low = 64, int gap_high = 64, int preamble = 512, int quiet_end = 0);
      laid.delete();
      void'(tcr_chan_add_gap(400));
      for (int i = 0; i < count; i++) begin
        laid.push_back(tcr_chan_add_sector(preamble, rng.data_seed()));
        void'(tcr_chan_add_run(quiet_end));
        void'(tcr_chan_add_gap(i == count - 1 ? 3000 : rng.range(gap_low, gap_high)));
      end
    endtask

    function automatic longint draw_phase();
      return longint'(rng.next() >> 40);
    endfunction

    // Starts a read whose bit 0 falls lead bits into the preamble of sector
    // first. The zone's start phase is set to the read phase first. The rise
    // waits for the block to be idle after the previous gate fall. With
    // rise_word given, the rise sees the channel's ADC word of that index.
    task automatic begin_read(int first, int zone, longint phase, int lead = -1, real offset = 0.0,
                              longint rise_word = -1);
      real first_bit_sample;
      longint rise;
      if (lead < 0) lead = rng.range(4, 24);
      if (zone < 16 && zone_valid_bits[zone] && shadow_image[zone][FLD_START_PHASE+:FLD_START_PHASE_W] != phase[23:0])
        set_zone(zone, with_phase(shadow_image[zone], phase));
      rise = cycle + 3;
      if (gate_fall_at != NEVER && rise < gate_fall_at + FLUSH + 2) rise = gate_fall_at + FLUSH + 2;
      adc_shift = rise_word < 0 ? 0 : rise_word - rise;
      zone_plan.push_back('{cycle + 1, zone});
      current_read.rise = rise;
      current_read.first_track_bit = tcr_chan_sector_bit(first, 0) + longint'(lead);
      current_read.phase = phase;
      current_read.omega = zone < 16 && zone_valid_bits[zone] ? zone_omega(shadow_image[zone]) : omega_q;
      current_read.zone = zone < 16 ? zone : 0;
      current_read.step = real'(current_read.omega) / real'(FRAC_ONE) / (1.0 + channel_ppm * 1.0e-6);
      current_read.open_loop = loop_cfg_value[0] ||
          (zone < 16 && shadow_image[zone][FLD_KP_ACQ+:FLD_LOOP_SHIFT_W] == '0);
      tcr_chan_set_rate(real'(current_read.omega) / real'(FRAC_ONE), channel_ppm);
      first_bit_sample = 8.0 * real'(rise + START_DELAY) + real'(phase) / real'(FRAC_ONE) +
          (offset - real'(current_read.first_track_bit)) * current_read.step;
      tcr_chan_render(first_bit_sample + 8.0 * real'(adc_shift));
      splice_at = NEVER;
      splice_bit = NEVER;
      splice_shift = 0.0;
      gate_rise_at = rise;
      gate_fall_at = NEVER;
      $display("cycle %0d: read rises in cycle %0d, zone %0d, phase 0x%06x, bit 0 on track bit %0d%s", cycle, rise,
               zone, phase, current_read.first_track_bit,
               $sformatf("%s%s", offset != 0.0 ? $sformatf(" %0.2f", offset) : "",
                         channel_ppm != 0.0 ? $sformatf(", rate %0.0f ppm", channel_ppm) : ""));
    endtask

    // Sequence number of the next mark, from the twin's count since reset.
    function automatic int seq_now();
      return tcr_twin_event_count(EV_SYNC_FOUND) & SEQ_MASK;
    endfunction

    // Registers what the delivered sector of the given sequence number must
    // hold.
    function automatic void expect_sector(int sector, int seq, bit clean = 1'b1, int zone = -1);
      expect_t entry;
      if (zone < 0) zone = current_read.zone;
      entry.sector = sector;
      entry.clean = clean;
      entry.exact = current_read.open_loop;
      entry.last_tap = data_end_cycle(current_read, sector, zone);
      entry.first_bit = read_bit(current_read, tcr_chan_sector_bit(sector, 2), zone);
      entry.first_sample = track_sample(tcr_chan_sector_bit(sector, 2) + longint'(zone_delay[zone]));
      entry.bit_period = current_read.step;
      expect_by_seq[seq & SEQ_MASK] = entry;
    endfunction

    task automatic schedule_fall(longint at);
      if (at <= cycle) at = cycle + 1;
      gate_fall_at = at;
    endtask

    task automatic wait_idle();
      wait_until_cycle(gate_fall_at + FLUSH + 2);
    endtask

    // Gate falls the given number of cycles after the last-tap cycle of the
    // sector's last data bit; the read must then be idle before returning.
    task automatic end_read_after(int sector, int delay = 16);
      schedule_fall(data_end_cycle(current_read, sector) + longint'(delay));
      wait_idle();
    endtask

    task automatic zone_select_at(longint at, int zone);
      zone_plan.push_back('{at, zone});
    endtask

    // Lets every sector in flight come out: past the last gate fall by L and
    // until no prediction is left and no packet is open.
    task automatic drain();
      longint give_up;
      step = "drain";
      if (gate_fall_at != NEVER) wait_until_cycle(gate_fall_at + LATENCY + 64);
      give_up = cycle + 4 * LATENCY;
      while (in_packet || tcr_twin_pending() != 0) begin
        if (cycle > give_up) begin
          fail($sformatf("%0d predicted sectors never completed", tcr_twin_pending() + int'(in_packet)));
          return;
        end
        @(posedge clk);
      end
      tick(16);
    endtask

    // END OF TEST CHECKS
    task automatic check_counters();
      reg_check(REG_CNT_DELIVERED, 32'(cnt_delivered), "CNT_DELIVERED");
      reg_check(REG_CNT_FAILED, 32'(cnt_failed), "CNT_FAILED");
      reg_check(REG_CNT_CORRECTED, 32'(cnt_corrected), "CNT_CORRECTED");
      reg_check(REG_CNT_ERASURES, 32'(cnt_erasures), "CNT_ERASURES");
      reg_check(REG_CNT_TIMEOUT, 32'(cnt_timeout), "CNT_TIMEOUT");
      reg_check(REG_CNT_OVERRUN, 32'(cnt_overrun), "CNT_OVERRUN");
      reg_check(REG_CNT_ABORT, 32'(cnt_abort), "CNT_ABORT");
      reg_check(REG_EVT_STICKY, 32'(sticky_expected), "EVT_STICKY");
    endtask

    // Loop and equalizer registers against the twin, at a quiet point or with
    // the loops frozen.
    task automatic check_loop_status(string when, bit timing = 1'b1);
      if (timing) reg_check(REG_LOOP_FREQ, 32'(tcr_twin_loop_freq()), {"LOOP_FREQ ", when});
      reg_check(REG_EQ_GAIN, 32'(tcr_twin_eq_gain()) & 32'h3FF, {"EQ_GAIN ", when});
      reg_check(REG_EQ_DC, 32'(tcr_twin_eq_dc()) & 32'hFF, {"EQ_DC ", when});
      for (int t = 0; t < 10; t++)
        reg_check(REG_EQ_TAP + 14'(4 * t), 32'(tcr_twin_eq_tap(t)) & 32'h3FF, $sformatf("EQ_TAP %0d %s", t, when));
    endtask

    task automatic clear_counters();
      logic [13:0] counters[7] = '{REG_CNT_DELIVERED, REG_CNT_FAILED, REG_CNT_CORRECTED, REG_CNT_ERASURES,
                                    REG_CNT_TIMEOUT, REG_CNT_OVERRUN, REG_CNT_ABORT};
      foreach (counters[i]) reg_write(counters[i], 32'(bus_rng.next()));
      reg_write(REG_EVT_STICKY, 32'h3F);
      cnt_delivered = 0;
      cnt_failed = 0;
      cnt_corrected = 0;
      cnt_erasures = 0;
      cnt_timeout = 0;
      cnt_overrun = 0;
      cnt_abort = 0;
      sticky_expected = '0;
    endtask

    task automatic final_checks();
      drain();
      step = "final checks";
      for (int kind = 0; kind < EVENTS; kind++)
        if (dut_events[kind] != tcr_twin_event_count(kind))
          fail($sformatf("%s events: %0d seen, twin %0d", event_name(kind), dut_events[kind],
                         tcr_twin_event_count(kind)));
      if (tcr_twin_cycle_count() != cycle)
        fail($sformatf("twin stepped %0d cycles, bench %0d", tcr_twin_cycle_count(), cycle));
      if (tcr_twin_pending() != 0) fail($sformatf("%0d predicted sectors left", tcr_twin_pending()));
      $display("events since reset: %0d marks, %0d timeouts, %0d sector ends, %0d aborts, %0d overruns, %0d zone errors",
               dut_events[0], dut_events[1], dut_events[2], dut_events[3], dut_events[4], dut_events[5]);
      $display("erasure lists compared with the twin at %0d handoffs, %0d of dropped sectors not compared",
               lists_compared, lists_skipped + handed_off.size());
      check_counters();
      if (tcr_twin_loop_settled()) check_loop_status("after the last read");
      else $display("loop registers not compared: the last read ended with timing errors still due");
      reg_check(REG_STATUS, 32'h1, "STATUS after the last read");
      if (delivered.size() != 0 && delivered[$].first_bit >= 0 && delivered[$].seq == ((seq_now() - 1) & SEQ_MASK))
        reg_check(REG_SYNC_POS, 32'(delivered[$].first_bit), "SYNC_POS");
      clear_counters();
      check_counters();
    endtask

    // BRING-UP
    task automatic configure();
      longint value;
      void'($value$plusargs("TEST=%s", test_name));
      void'($value$plusargs("SEED=%d", seed));
      void'($value$plusargs("CASES=%s", case_dir));
      void'($value$plusargs("EVENT_SLACK=%d", event_slack));
      max_cycles = test_budget(test_name);
      if ($value$plusargs("MAX_CYCLES=%d", value)) max_cycles = value;
      rng = new(longint'(seed));
      bus_rng = new(longint'(seed) + 101);
      ready_rng = new(longint'(seed) + 202);
      for (int kind = 0; kind < EVENTS; kind++) diverged_since[kind] = -1;
    endtask

    // Reset is low in cycles 0 to 3. The channel gets the d20 rate and
    // density at high SNR unless a test changes it.
    task automatic start_bench();
      tcr_chan_reset(seed);
      tcr_twin_reset();
      tcr_chan_set_channel(100.0, 2.0, 1.0, 0.0);
      load_case("d20", case_d20, delay_d20);
      load_case("d24", case_d24, delay_d24);
      for (int zone = 0; zone < 16; zone++) zone_delay[zone] = delay_d20;
      zone_delay[1] = delay_d24;
      omega_q = zone_omega(case_d20);
      if (zone_omega(case_d24) != omega_q)
        $fatal(1, "zone cases d20 and d24 have different omega (0x%07x, 0x%07x)", omega_q,
               zone_omega(case_d24));
      tcr_chan_set_rate(real'(omega_q) / real'(FRAC_ONE), 0.0);
      phase_q = draw_phase();
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = '0;
      pwdata = '0;
      pstrb = '0;
      pprot = '0;
      forget_zones();
      wait_until_cycle(reset_until);
    endtask

    task automatic bring_up();
      step = "bring-up";
      wait_init_done();
      setup_zones();
    endtask

    task automatic run();
      configure();
      $display("TEST %s SEED %0d", test_name, seed);
      start_bench();
`ifdef TCR_SYSTEM
      begin
        bit found;
        run_sys_test(found);
        if (!found) run_test();
      end
`else
      run_test();
`endif
      final_checks();
      if (errors != 0) $fatal(1, "TEST %s SEED %0d FAILED, %0d errors", test_name, seed, errors);
      $display("TEST %s SEED %0d PASSED: %0d cycles, %0d sectors delivered, events lag the twin by up to %0d cycles",
               test_name, seed, cycle, delivered.size(), longest_divergence);
      $finish;
    endtask

    // TESTS
`include "tcr_tb_tests.svh"
`ifdef TCR_SYSTEM
`include "tcr_tb_sys_tests.svh"
`endif

  endclass

  test_env env;

  initial begin : main
    env = new();
    env.run();
  end

endmodule
