// DISK AND FORMAT
// PRE meets the field limit down to 6 samples per cell with QUAL_COUNT 4.
real spc = 8.0;
real ppm = 0.0;
real snr_db = 30.0;
int pre_cells = 116;
int pad_cells = 16;
int burst_cells = 32;
int gap_cells = 8;
int sam_pattern = 'hF1A4;
int period_cells = 1500;

// REGISTER SETTINGS
int wedge_count = 256;
int qual_thr = 8000;
int qual_count = 4;
int sam_errors_max = 1;
int sam_search = 80;  // at least PRE / 2 + 16
int sam_tol = 64;
int miss_limit = 3;
int search_limit = 1024;
int gate_lead = 2048;
int zone = 0;
real zone_spc[int];  // samples per cell of each zone entry written

// WEDGES ON THE DISK
real disk_first_cell;  // start cell of wedge index 0
int wedge_base;  // wedge number of index 0
int planned;  // indices below this one are planned
real w_start[int];
int w_track[int];
int w_number[int];
real w_offtrack[int];

// GATE_LEAD writes, by the clock of their access phase
longint lead_write_clock[$];
int lead_write_value[$];

localparam longint CLOCKS_PER_WEDGE_MAX = 4000;

// HELPERS
task automatic cycles(int count);
  repeat (count) @(posedge clk);
endtask

// DUT clock of the cycle that the last rising edge started
function automatic longint clock_now();
  return bus.cycle - driver.clock0_cycle;
endfunction

task automatic wait_clock(longint clock);
  while (clock_now() < clock) @(posedge clk);
endtask

task automatic wait_out_of_reset();
  while (driver.in_reset || driver.reset_left > 0) @(posedge clk);
endtask

function automatic void check(bit condition, string message);
  if (!condition) fail(message);
endfunction

// Real with its sign always written, because Verilator has no %+ format
function automatic string signed_text(real value, int digits);
  string text = digits == 2 ? $sformatf("%.2f", value < 0.0 ? -value : value) :
      digits == 4 ? $sformatf("%.4f", value < 0.0 ? -value : value) :
      $sformatf("%.5f", value < 0.0 ? -value : value);
  return {value < 0.0 ? "-" : "+", text};
endfunction

function automatic real pes_fraction(bit [31:0] value);
  return real'(signed'(value[15:0])) / 16384.0;
endfunction

function automatic longint dut_sample_of_cell(real position);
  return longint'($ceil(tcr_sv_chan_sample_of_cell(position))) - driver.chan_base;
endfunction

// Cell that the readback reaches at a channel sample, by Newton steps on the
// channel's piecewise linear map.
function automatic real cell_at_sample(real sample);
  real position = sample / spc;
  for (int i = 0; i < 4; i++) begin
    real s0 = tcr_sv_chan_sample_of_cell(position);
    real slope = tcr_sv_chan_sample_of_cell(position + 1.0) - s0;
    position += (sample - s0) / slope;
  end
  return position;
endfunction

function automatic int sam_offset_cells();
  return int'(tcr_sv_chan_sam_cell(0.0));
endfunction

// SAM sample of a planned wedge in DUT samples, the first sample after its
// last mid-bit
function automatic longint sam_sample(int index);
  return dut_sample_of_cell(tcr_sv_chan_sam_cell(w_start[index]));
endfunction

// REGISTERS
task automatic reg_access(bit write, int addr, bit [31:0] data, bit [3:0] strb, longint clock,
                          output bit [31:0] rdata, output bit error);
  tcr_servo_apb_item item = new();
  item.write = write;
  item.addr = SERVO_APB_ADDR_W'(addr);
  item.data = data;
  item.strb = strb;
  if (clock >= 0) item.at_cycle = driver.clock0_cycle + clock;
  driver.queue.push_back(item);
  while (!item.done) @(posedge clk);
  rdata = item.rdata;
  error = item.error;
endtask

task automatic reg_write(int addr, bit [31:0] data, bit [3:0] strb = 4'hF);
  bit [31:0] rdata;
  bit error;
  reg_access(1'b1, addr, data, strb, -1, rdata, error);
endtask

task automatic reg_read(int addr, output bit [31:0] data);
  bit error;
  reg_access(1'b0, addr, 0, 0, -1, data, error);
endtask

// Access phase in the given DUT clock
task automatic reg_write_at(longint clock, int addr, bit [31:0] data);
  bit [31:0] rdata;
  bit error;
  reg_access(1'b1, addr, data, 4'hF, clock, rdata, error);
endtask

task automatic reg_read_at(longint clock, int addr, output bit [31:0] data);
  bit error;
  reg_access(1'b0, addr, 0, 0, clock, data, error);
endtask

function automatic tcr_servo_apb_item post_write_at(longint clock, int addr, bit [31:0] data);
  tcr_servo_apb_item item = new();
  item.write = 1'b1;
  item.addr = SERVO_APB_ADDR_W'(addr);
  item.data = data;
  item.strb = 4'hF;
  item.at_cycle = driver.clock0_cycle + clock;
  driver.queue.push_back(item);
  return item;
endfunction

task automatic expect_reg(int addr, bit [31:0] value, string what);
  bit [31:0] data;
  reg_read(addr, data);
  check(data == value, $sformatf("%s: 0x%03h reads 0x%08h, expected 0x%08h", what, addr, data,
                                 value));
endtask

function automatic bit [31:0] format_word();
  return 32'(pad_cells) | (32'(burst_cells) << 8) | (32'(gap_cells) << 16);
endfunction

function automatic bit [31:0] sam_word();
  return 32'(sam_pattern) | (32'(wedge_count) << 16);
endfunction

function automatic bit [31:0] qual_word();
  return 32'(qual_thr) | (32'(qual_count) << 16) | (32'(sam_errors_max) << 20) |
      (32'(sam_search) << 24);
endfunction

function automatic bit [31:0] window_word();
  return 32'(sam_tol) | (32'(miss_limit) << 12) | (32'(search_limit) << 16);
endfunction

function automatic bit [31:0] freq_of(real zone_spc);
  return 32'(longint'($floor(16777216.0 / zone_spc + 0.5)));
endfunction

function automatic bit [31:0] period_of(real zone_spc);
  return 32'(longint'($floor(real'(period_cells) * zone_spc * 256.0 + 0.5)));
endfunction

function automatic int zone_freq_addr(int z);
  return int'(SA_ZONE0) + 8 * z;
endfunction

function automatic int zone_period_addr(int z);
  return int'(SA_ZONE0) + 8 * z + 4;
endfunction

task automatic write_zone(int z, real entry_spc);
  reg_write(zone_freq_addr(z), freq_of(entry_spc));
  reg_write(zone_period_addr(z), period_of(entry_spc));
  zone_spc[z] = entry_spc;
endtask

task automatic configure();
  reg_write(SA_FORMAT, format_word());
  reg_write(SA_SAM, sam_word());
  reg_write(SA_QUAL, qual_word());
  reg_write(SA_WINDOW, window_word());
  write_gate_lead(gate_lead);
  write_zone(zone, spc);
endtask

// Returns the clock of the CTRL write, whose restart raises the gate
// RESTART_LOW + 1 clocks later.
task automatic enable(output longint clock);
  bit [31:0] rdata;
  bit error;
  reg_access(1'b1, SA_CTRL, 1, 4'hF, -1, rdata, error);
  clock = sb.clock;
endtask

// Clock numbers restart after a reset, so the histories start again.
function automatic void clear_history();
  sb.dut_hist.clear();
  sb.twin_hist.clear();
  sb.pred.delete();
  sb.pred_clock.delete();
  lead_write_clock.delete();
  lead_write_value.delete();
endfunction

task automatic reset_for(int count);
  @(posedge clk);
  driver.reset_left = count;
  cycles(1);
  wait_out_of_reset();
  clear_history();
endtask

// CHANNEL
real disk_phase;

task automatic start_disk();
  disk_phase = rng.uniform(0.0, 1.0);
  tcr_sv_chan_start(spc, ppm, disk_phase, snr_db, seed, pre_cells, pad_cells, burst_cells,
                    gap_cells, sam_pattern);
  driver.chan_on = 1'b1;
endtask

// Starts the same disk again with a four-clock reset, so that a run repeats
// the samples of the first one clock for clock.
task automatic restart_disk();
  @(posedge clk);
  driver.reset_left = 4;
  driver.chan_clocks = 0;
  driver.plan.delete();
  tcr_sv_chan_start(spc, ppm, disk_phase, snr_db, seed, pre_cells, pad_cells, burst_cells,
                    gap_cells, sam_pattern);
  cycles(1);
  wait_out_of_reset();
  clear_history();
endtask

// zone_sel and the ADC clock change together in the next cycle
task automatic change_zone(int new_zone, real new_spc);
  driver.zone_next = new_zone;
  driver.retune_spc = new_spc;
  zone = new_zone;
  spc = new_spc;
endtask

function automatic void plan_at(int index, real start_cell, int flags = 0, int sam_errors = 0,
                                int number = -1);
  wedge_plan_t w;
  w.start_cell = start_cell;
  w.track = int'(rng.next() & 32'hF_FFFF);
  w.wedge = number >= 0 ? number : (wedge_base + index) % wedge_count;
  w.offtrack = rng.uniform(-0.4, 0.4);
  w.flags = flags;
  w.sam_errors = sam_errors;
  w_start[index] = w.start_cell;
  w_track[index] = w.track;
  w_number[index] = w.wedge;
  w_offtrack[index] = w.offtrack;
  driver.plan.push_back(w);
  if (index >= planned) planned = index + 1;
endfunction

function automatic void plan(int index, int flags = 0, int sam_errors = 0, int number = -1);
  plan_at(index, disk_first_cell + real'(index) * real'(period_cells), flags, sam_errors, number);
endfunction

function automatic void set_offtrack(int index, real offtrack);
  driver.plan[driver.plan.size()-1].offtrack = offtrack;
  w_offtrack[index] = offtrack;
endfunction

// Places a wedge so that its anchor lands on the given DUT sample: the SAM's
// last mid-bit lies half a sample before it.
function automatic void plan_anchor(int index, longint anchor, int flags = 0);
  real mid_bit = real'(anchor + driver.chan_base) - 0.5;
  plan_at(index, cell_at_sample(mid_bit) - real'(sam_offset_cells()), flags);
endfunction

// Puts the disk's wedge 0 a given number of samples ahead of the readback.
function automatic void place_disk(int samples_ahead);
  disk_first_cell = $floor(cell_at_sample(real'(driver.chan_sample() + samples_ahead)));
  planned = 0;
endfunction

// Disk, reset and registers
task automatic open_session();
  start_disk();
  wait_out_of_reset();
  configure();
endtask

// SEARCH, and a train whose first wedge starts a given number of samples
// ahead
task automatic start_train(int wedges, int first_gap_samples = 700);
  longint enabled;
  enable(enabled);
  place_disk(first_gap_samples);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i);
endtask

task automatic begin_session(int wedges);
  open_session();
  start_train(wedges);
endtask

// RESULTS
// Waits until the twin has delivered the given number of results since the
// history was cleared.
task automatic wait_results(int count, longint limit_clocks = 0);
  longint deadline;
  if (limit_clocks == 0) limit_clocks = longint'(count + 2) * CLOCKS_PER_WEDGE_MAX;
  deadline = clock_now() + limit_clocks;
  while (sb.twin_hist.results.size() < count && clock_now() < deadline) @(posedge clk);
  if (sb.twin_hist.results.size() < count)
    fail($sformatf("%0d results of %0d within %0d clocks", sb.twin_hist.results.size(), count,
                   limit_clocks));
endtask

task automatic wait_twin_event(int field, longint after, output longint clock,
                               input longint limit_clocks = 4 * CLOCKS_PER_WEDGE_MAX);
  longint deadline = clock_now() + limit_clocks;
  clock = -1;
  while (clock_now() < deadline) begin
    @(posedge clk);
    clock = sb.twin_hist.last_event(field);
    if (clock > after) return;
  end
  fail($sformatf("no %s within %0d clocks", FIELD_NAME[field], limit_clocks));
  clock = -1;
endtask

// Wedge index of a result, from its anchor
function automatic int index_of(tcr_servo_result r);
  int best = -1;
  longint best_distance = longint'(period_cells) * 8;
  for (int i = 0; i < planned; i++) begin
    longint distance = longint'(signed'(r.f[F_ANCHOR] - 32'(sam_sample(i))));
    if (distance < 0) distance = -distance;
    if (distance < best_distance) begin
      best = i;
      best_distance = distance;
    end
  end
  return best;
endfunction

// The design's results since the history was cleared, by wedge index
function automatic void results_by_index(output tcr_servo_result got[int]);
  got.delete();
  foreach (sb.dut_hist.results[k]) begin
    tcr_servo_result r = sb.dut_hist.results[k];
    int i = index_of(r);
    if (i < 0) fail($sformatf("result at clock %0d with anchor %0d belongs to no wedge", r.clock, r.f[F_ANCHOR]));
    else if (got.exists(i)) fail($sformatf("two results for wedge %0d", i));
    else got[i] = r;
  end
endfunction

// A found wedge carries what was written, anchored on the first sample after
// its SAM's last mid-bit.
function automatic void check_found(tcr_servo_result r, int i, string what);
  longint offset = longint'(signed'(r.f[F_ANCHOR] - 32'(sam_sample(i))));
  check(r.f[F_FOUND] == 1 && r.f[F_COASTED] == 0,
        $sformatf("%s: wedge %0d found %0d coasted %0d, expected found", what, i, r.f[F_FOUND],
                  r.f[F_COASTED]));
  if (r.f[F_FOUND] != 1) return;
  check(r.f[F_TRACK] == 32'(w_track[i]) && r.f[F_WEDGE] == 32'(w_number[i]),
        $sformatf("%s: wedge %0d track %0d wedge %0d, written %0d and %0d", what, i, r.f[F_TRACK],
                  r.f[F_WEDGE], w_track[i], w_number[i]));
  check(offset >= -1 && offset <= 1,
        $sformatf("%s: wedge %0d anchor %0d samples from its SAM", what, i, offset));
endfunction

function automatic void check_coasted(tcr_servo_result r, int i, string what);
  check(r.f[F_FOUND] == 0 && r.f[F_COASTED] == 1 && r.f[F_TRACK] == 0 && r.f[F_REL_MIN] == 0,
        $sformatf("%s: wedge %0d found %0d coasted %0d track %0d rel_min %0d, expected coasted",
                  what, i, r.f[F_FOUND], r.f[F_COASTED], r.f[F_TRACK], r.f[F_REL_MIN]));
endfunction

function automatic int burst_sum(tcr_servo_result r);
  return int'(r.f[F_A] + r.f[F_B] + r.f[F_C] + r.f[F_D]);
endfunction

// Expected TRACK rise after a fall, from floor(P) and the gate lead
function automatic longint expected_rise(longint pred, int lead, longint fall, output bit late);
  longint target = pred - lead;
  longint earliest = fall + RESTART_LOW;
  longint at = target >= 0 ? target / 8 : -1;
  late = 8 * earliest > target;
  return at > earliest ? at : earliest;
endfunction

// Gate lead taken by a rise: the last write that completed three or more
// clocks before it
function automatic int lead_at(longint rise);
  int lead = int'(SR_GATE_LEAD);
  foreach (lead_write_clock[j]) if (lead_write_clock[j] <= rise - 3) lead = lead_write_value[j];
  return lead;
endfunction

task automatic write_gate_lead(int value, longint clock = -1);
  bit [31:0] rdata;
  bit error;
  reg_access(1'b1, SA_GATE_LEAD, value, 4'hF, clock, rdata, error);
  lead_write_clock.push_back(sb.clock);
  lead_write_value.push_back(value);
endtask

// Every result's gate fall is W + 1, RESULT_LATENCY - 1 clocks before the
// result. The rise after result k follows the prediction made at that
// wedge's SAM or miss and the gate lead taken at its own rise, unless k is
// in skip (a restart or lost wedge).
function automatic void check_gate_edges(string what, int skip[int]);
  tcr_servo_history h = sb.dut_hist;
  for (int k = 0; k < h.results.size(); k++) begin
    longint fall = h.results[k].clock - RESULT_TO_FALL;
    longint own_rise = -1;
    bit found_fall = 1'b0;
    foreach (h.falls[j]) if (h.falls[j] == fall) found_fall = 1'b1;
    check(found_fall, $sformatf("%s: result at clock %0d without a gate fall at %0d", what,
                                h.results[k].clock, fall));
    foreach (h.rises[j]) if (h.rises[j] < fall) own_rise = h.rises[j];
    if (k + 1 < h.results.size() && !skip.exists(k)) begin
      longint pred = -1;
      longint rise = -1;
      longint expected;
      int lead = lead_at(own_rise);
      bit late;
      foreach (sb.pred_clock[j])
        if (sb.pred_clock[j] < fall && sb.pred_clock[j] > own_rise && j < sb.pred.size())
          pred = sb.pred[j];
      foreach (h.rises[j])
        if (h.rises[j] > fall) begin
          rise = h.rises[j];
          break;
        end
      expected = expected_rise(pred, lead, fall, late);
      check(rise == expected,
            $sformatf("%s: rise after the fall in clock %0d is in clock %0d, expected %0d (floor(P) %0d, lead %0d)",
                      what, fall, rise, expected, pred, lead));
      check(late == (h.events_between(F_EVT_LATE_GATE, rise, rise) == 1),
            $sformatf("%s: evt_late_gate %0b at the rise in clock %0d, expected %0b", what,
                      !late, rise, late));
    end
  end
endfunction

function automatic void check_no_event(int field, string what);
  check(sb.dut_hist.count(field) == 0,
        $sformatf("%s: %0d %s seen, expected none", what, sb.dut_hist.count(field),
                  FIELD_NAME[field]));
endfunction

function automatic void check_event_count(int field, int count, string what);
  check(sb.dut_hist.count(field) == count,
        $sformatf("%s: %0d %s seen, expected %0d", what, sb.dut_hist.count(field),
                  FIELD_NAME[field], count));
endfunction

// Gate low in clocks from to to, and high in clock rise
function automatic void check_gate_low(longint from, longint to, longint rise, string what);
  tcr_servo_history h = sb.dut_hist;
  foreach (h.rises[j])
    check(!(h.rises[j] > from && h.rises[j] <= to),
          $sformatf("%s: gate rose in clock %0d, expected low in %0d to %0d", what, h.rises[j],
                    from, to));
  if (rise >= 0) begin
    bit seen = 1'b0;
    foreach (h.rises[j]) if (h.rises[j] == rise) seen = 1'b1;
    check(seen, $sformatf("%s: no gate rise in clock %0d", what, rise));
  end
endfunction

task automatic wait_twin_fall(output longint fall);
  int falls = sb.twin_hist.falls.size();
  longint deadline = clock_now() + 2 * CLOCKS_PER_WEDGE_MAX;
  while (sb.twin_hist.falls.size() == falls && clock_now() < deadline) @(posedge clk);
  if (sb.twin_hist.falls.size() == falls) begin
    fail("no gate fall of the twin");
    fall = -1;
  end else fall = sb.twin_hist.falls[falls];
endtask

task automatic counters_by_hand(string what, int parity = -1);
  int expected[5];
  int addr[5] = '{SA_CNT_WEDGES, SA_CNT_SAMS, SA_CNT_MISSES, SA_CNT_PARITY, SA_CNT_LOST};
  int parity_seen = 0;
  foreach (sb.dut_hist.results[k])
    parity_seen += int'(sb.dut_hist.results[k].f[F_PARITY_ERR] & sb.dut_hist.results[k].f[F_FOUND]);
  expected[0] = sb.dut_hist.results.size();
  expected[1] = sb.dut_hist.count(F_EVT_SAM_FOUND);
  expected[2] = sb.dut_hist.count(F_EVT_MISS);
  expected[3] = parity >= 0 ? parity : parity_seen;
  expected[4] = sb.dut_hist.count(F_EVT_LOST);
  foreach (addr[i]) expect_reg(addr[i], expected[i], what);
endtask

task automatic finish_test();
  cycles(8);
  sb.settle_reads(1'b1);
  $display("TEST %s SEED %0d: %s", test_name, seed, sb.summary());
  if (errors == 0) $display("TEST %s SEED %0d PASSED", test_name, seed);
  else $display("TEST %s SEED %0d FAILED with %0d errors", test_name, seed, errors);
  $finish;
endtask

function automatic real true_period(int entry = -1);
  real cell_spc = entry >= 0 && zone_spc.exists(entry) ? zone_spc[entry] : spc;
  return real'(period_cells) * cell_spc / (1.0 + ppm * 1e-6);
endfunction

// Found wedges of a train: written track and wedge, no flags, and the
// measured interval within two samples of the written period
function automatic void check_train(tcr_servo_result got[int], int first, int last, string what,
                                    int exempt[int]);
  for (int i = first; i <= last; i++) begin
    if (exempt.exists(i)) continue;
    if (!got.exists(i)) begin
      fail($sformatf("%s: no result for wedge %0d", what, i));
      continue;
    end
    check_found(got[i], i, what);
    check(got[i].f[F_PARITY_ERR] == 0 && got[i].f[F_WEDGE_MISMATCH] == 0 &&
          got[i].f[F_ZERO_DEN] == 0 && got[i].f[F_LOST] == 0,
          $sformatf("%s: wedge %0d flags parity %0d mismatch %0d zero_den %0d lost %0d", what, i,
                    got[i].f[F_PARITY_ERR], got[i].f[F_WEDGE_MISMATCH], got[i].f[F_ZERO_DEN],
                    got[i].f[F_LOST]));
    if (got[i].f[F_INTERVAL] != 0) begin
      real period = true_period(int'(got[i].f[F_ZONE]));
      real error = real'(got[i].f[F_INTERVAL]) - period;
      check(error > -2.0 && error < 2.0,
            $sformatf("%s: wedge %0d interval %0d, written period %0.1f samples", what, i,
                      got[i].f[F_INTERVAL], period));
    end
  end
endfunction

// TESTS
task automatic test_track_train();
  int wedges = 16;
  tcr_servo_result got[int];
  int none[int];
  ppm = rng.uniform(-500.0, 500.0);
  begin_session(wedges);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "train", none);
  for (int i = 0; i < wedges && got.exists(i); i++) begin
    check(got[i].f[F_MODE] == (i == 0 ? MODE_SEARCH_V : MODE_TRACK_V),
          $sformatf("train: wedge %0d srv_mode %0d", i, got[i].f[F_MODE]));
    if (i == 0) check(got[i].f[F_INTERVAL] == 0, "train: interval on the SEARCH wedge");
    if (i >= 1) check(got[i].f[F_INTERVAL] != 0, $sformatf("train: no interval on wedge %0d", i));
  end
  check_no_event(F_EVT_MISS, "train");
  check_no_event(F_EVT_LOST, "train");
  check_no_event(F_EVT_LATE_GATE, "train");
  check_no_event(F_EVT_SEARCH_TIMEOUT, "train");
  check_event_count(F_EVT_SAM_FOUND, wedges, "train");
  check_gate_edges("train", none);
  counters_by_hand("train");
  expect_reg(SA_STATUS, 32'h2 | (32'(w_number[wedges-1]) << 16) | (32'h1 << 8), "train STATUS");
endtask

// SEARCH runs over three wedge periods of data before the first wedge.
task automatic test_search_data();
  int wedges = 5;
  tcr_servo_result got[int];
  int none[int];
  longint enabled;
  qual_thr = 6000;
  start_disk();
  wait_out_of_reset();
  configure();
  enable(enabled);
  place_disk(3 * period_cells * 8);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i);
  wait_results(wedges, 10 * CLOCKS_PER_WEDGE_MAX);
  results_by_index(got);
  check(sb.dut_hist.results.size() == wedges,
        $sformatf("search: %0d results for %0d wedges", sb.dut_hist.results.size(), wedges));
  check_train(got, 0, wedges - 1, "search", none);
  if (got.exists(0)) check(got[0].f[F_MODE] == MODE_SEARCH_V, "search: first wedge not in SEARCH");
  check(sb.dut_hist.events[0].size() == 0 || sb.dut_hist.events[0][0] > sam_sample(0) / 8,
        "search: SAM found in the data before the first wedge");
endtask

// SAM anchors at floor(P) +- SAM_TOL are found and one sample further out
// they are not.
task automatic test_sam_window();
  int offsets[$] = '{0, sam_tol, 0, -sam_tol, 0, sam_tol + 1, 0, -sam_tol - 1, 0, 0};
  longint anchor[int];
  tcr_servo_result got[int];
  int start = 3;
  begin_session(start);
  while (sb.pred.size() < start) @(posedge clk);
  for (int n = 0; n < offsets.size(); n++) begin
    int i = start + n;
    int seen = sb.pred.size();
    anchor[i] = sb.pred[seen-1] + offsets[n];
    plan_anchor(i, anchor[i]);
    while (sb.pred.size() == seen) @(posedge clk);
  end
  wait_results(start + offsets.size());
  results_by_index(got);
  for (int n = 0; n < offsets.size(); n++) begin
    int i = start + n;
    bit in_window = offsets[n] >= -sam_tol && offsets[n] <= sam_tol;
    if (!got.exists(i)) begin
      fail($sformatf("window: no result for wedge %0d", i));
      continue;
    end
    if (in_window) begin
      check_found(got[i], i, $sformatf("window offset %0d", offsets[n]));
      check(got[i].f[F_ANCHOR] == 32'(anchor[i]),
            $sformatf("window: wedge %0d anchor %0d, placed at %0d, floor(P) plus %0d", i,
                      got[i].f[F_ANCHOR], anchor[i], offsets[n]));
    end else begin
      check_coasted(got[i], i, $sformatf("window offset %0d", offsets[n]));
      check(got[i].f[F_ANCHOR] == 32'(anchor[i] - offsets[n]),
            $sformatf("window: coasted wedge %0d anchor %0d, floor(P) %0d", i, got[i].f[F_ANCHOR],
                      anchor[i] - offsets[n]));
    end
  end
  check_event_count(F_EVT_MISS, 2, "window");
  check_no_event(F_EVT_LOST, "window");
endtask

// Coasted wedges keep their bursts on the written windows, so their burst
// sum stays near that of the found wedges.
function automatic void check_coast_bursts(tcr_servo_result got[int], int coasted[int],
                                           string what);
  real found_sum = 0.0;
  int found = 0;
  foreach (got[i])
    if (!coasted.exists(i) && got[i].f[F_FOUND] == 1) begin
      found_sum += real'(burst_sum(got[i]));
      found++;
    end
  if (found == 0) return;
  foreach (coasted[i])
    if (got.exists(i))
      check(real'(burst_sum(got[i])) > 0.85 * found_sum / real'(found),
            $sformatf("%s: coasted wedge %0d burst sum %0d, found wedges %0.0f on average", what,
                      i, burst_sum(got[i]), found_sum / real'(found)));
endfunction

task automatic test_coast_ppm();
  int wedges = 24;
  int missed[int] = '{6: WF_NO_SAM, 12: WF_SAM_ERRORS, 13: WF_SAM_ERRORS, 20: WF_NO_SAM};
  tcr_servo_result got[int];
  int none[int];
  longint enabled;
  ppm = seed % 2 == 1 ? 1000.0 : -1000.0;
  start_disk();
  wait_out_of_reset();
  configure();
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i, missed.exists(i) ? missed[i] : 0, 4);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "coast", missed);
  foreach (missed[i])
    if (got.exists(i)) begin
      check_coasted(got[i], i, "coast");
      check(got[i].f[F_WEDGE] == 32'(w_number[i]) && got[i].f[F_WEDGE_MISMATCH] == 0,
            $sformatf("coast: coasted wedge %0d srv_wedge %0d mismatch %0d, expected %0d", i,
                      got[i].f[F_WEDGE], got[i].f[F_WEDGE_MISMATCH], w_number[i]));
      check(got[i].f[F_ANCHOR] - 32'(sam_sample(i)) + 32'(sam_tol) <= 32'(2 * sam_tol),
            $sformatf("coast: wedge %0d coasted from %0d, SAM at %0d", i, got[i].f[F_ANCHOR],
                      sam_sample(i)));
    end
  check_coast_bursts(got, missed, "coast");
  check_event_count(F_EVT_MISS, 4, "coast");
  check_no_event(F_EVT_LOST, "coast");
  check_gate_edges("coast", none);
  counters_by_hand("coast");
endtask

// Three missing wedges at MISS_LIMIT 3: the third is lost, SEARCH starts
// from its fall and finds the next wedge.
task automatic test_lost_reacquire();
  int wedges = 18;
  int missed[int] = '{8: WF_NO_SAM, 9: WF_NO_SAM, 10: WF_NO_SAM};
  int skip[int] = '{10: 1};
  tcr_servo_result got[int];
  longint enabled;
  longint fall;
  ppm = seed % 2 == 1 ? 1000.0 : -1000.0;
  start_disk();
  wait_out_of_reset();
  configure();
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i, missed.exists(i) ? missed[i] : 0);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "lost", missed);
  foreach (missed[i]) if (got.exists(i)) check_coasted(got[i], i, "lost");
  check_event_count(F_EVT_LOST, 1, "lost");
  check_event_count(F_EVT_MISS, 3, "lost");
  if (sb.dut_hist.count(F_EVT_LOST) == 1)
    check(sb.dut_hist.events_between(F_EVT_MISS, sb.dut_hist.events[F_EVT_LOST-F_EVT_FIRST][0],
                                     sb.dut_hist.events[F_EVT_LOST-F_EVT_FIRST][0]) == 1,
          "lost: evt_lost without evt_miss in its clock");
  if (got.exists(10) && got.exists(11)) begin
    check(got[10].f[F_LOST] == 1 && got[8].f[F_LOST] == 0 && got[9].f[F_LOST] == 0,
          "lost: srv_lost not on the third miss alone");
    fall = got[10].clock - RESULT_TO_FALL;
    check_gate_low(fall - 1, fall + RESTART_LOW - 1, fall + RESTART_LOW, "lost");
    check(got[11].f[F_MODE] == MODE_SEARCH_V && got[11].f[F_INTERVAL] == 0,
          $sformatf("lost: reacquired wedge srv_mode %0d interval %0d", got[11].f[F_MODE],
                    got[11].f[F_INTERVAL]));
    for (int i = 11; i < wedges && got.exists(i); i++)
      check(got[i].f[F_WEDGE_MISMATCH] == 0, $sformatf("lost: wedge-number flag on wedge %0d", i));
  end
  check_gate_edges("lost", skip);
endtask

// SV1: one SAM destroyed in ten at +-1,000 ppm never builds up to a lost
// event, and no wedge-number flag follows a coast or a reacquisition.
task automatic test_sv1();
  int wedges = 32;
  int destroyed[int] = '{5: WF_SAM_ERRORS, 15: WF_SAM_ERRORS, 25: WF_SAM_ERRORS};
  int skip[int] = '{19: 1};
  tcr_servo_result got[int];
  longint enabled;
  ppm = seed % 2 == 1 ? 1000.0 : -1000.0;
  miss_limit = 3;
  start_disk();
  wait_out_of_reset();
  configure();
  enable(enabled);
  place_disk(700);
  wedge_base = wedge_count - 12;
  for (int i = 0; i < wedges; i++) plan(i, destroyed.exists(i) ? destroyed[i] : 0, 6);

  // reacquisition between wedges 19 and 20
  wait_results(20);
  cycles(10);
  reg_write(SA_CTRL, 3);
  wait_results(wedges);

  results_by_index(got);
  check_train(got, 0, wedges - 1, "sv1", destroyed);
  foreach (destroyed[i])
    if (got.exists(i)) begin
      check_coasted(got[i], i, "sv1");
      check(got[i].f[F_WEDGE] == 32'(w_number[i]),
            $sformatf("sv1: coasted wedge %0d srv_wedge %0d, expected %0d", i, got[i].f[F_WEDGE],
                      w_number[i]));
    end
  foreach (got[i])
    check(got[i].f[F_WEDGE_MISMATCH] == 0 && got[i].f[F_PARITY_ERR] == 0,
          $sformatf("sv1: wedge %0d mismatch %0d parity %0d", i, got[i].f[F_WEDGE_MISMATCH],
                    got[i].f[F_PARITY_ERR]));
  foreach (destroyed[i])
    if (got.exists(i + 1))
      check(got[i+1].f[F_FOUND] == 1 && got[i+1].f[F_WEDGE_MISMATCH] == 0,
            $sformatf("sv1: wedge %0d after the coast found %0d mismatch %0d", i + 1,
                      got[i+1].f[F_FOUND], got[i+1].f[F_WEDGE_MISMATCH]));
  if (got.exists(20) && got.exists(21)) begin
    check(got[20].f[F_MODE] == MODE_SEARCH_V && got[20].f[F_WEDGE_MISMATCH] == 0,
          "sv1: wedge 20 not reacquired in SEARCH without a flag");
    check(got[21].f[F_MODE] == MODE_TRACK_V && got[21].f[F_WEDGE_MISMATCH] == 0,
          "sv1: wedge 21 after the reacquisition flagged");
  end
  check_coast_bursts(got, destroyed, "sv1");
  check_no_event(F_EVT_LOST, "sv1");
  check_event_count(F_EVT_MISS, 3, "sv1");
  check_gate_edges("sv1", skip);
endtask

// Plans a wedge whose preamble starts the given number of clocks after a
// DUT clock, at the present cell rate
function automatic void plan_after_clock(int index, longint clock, int clocks_after);
  longint sample = 8 * (clock + clocks_after) + driver.chan_base;
  plan_at(index, cell_at_sample(real'(sample)));
endfunction

// SV2: SEARCH retakes the zone entry at a zone change and the registers at
// every timeout.
task automatic test_sv2();
  longint enabled;
  longint change;
  longint timeout;
  longint rise;
  longint written;
  tcr_servo_result r;
  int index = 0;
  search_limit = 16;
  start_disk();
  wait_out_of_reset();
  configure();
  write_zone(3, 10.0);
  wedge_base = rng.below(wedge_count);
  enable(enabled);

  // zone change in SEARCH, well before the first wedge
  wait_clock(enabled + 300);
  change = clock_now();
  change_zone(3, 10.0);
  plan_after_clock(index++, change, 60);
  wait_results(1);
  r = sb.dut_hist.results.size() > 0 ? sb.dut_hist.results[0] : null;
  check_event_count(F_EVT_ZONE_CHANGE, 1, "sv2 zone");
  check(sb.dut_hist.last_event(F_EVT_ZONE_CHANGE) == change + 1,
        $sformatf("sv2: evt_zone_change in clock %0d for the change in clock %0d",
                  sb.dut_hist.last_event(F_EVT_ZONE_CHANGE), change));
  check_gate_low(change, change + RESTART_LOW, change + RESTART_LOW + 1, "sv2 zone");
  if (r != null) begin
    check_found(r, 0, "sv2 zone");
    check(r.f[F_ZONE] == 3 && r.f[F_MODE] == MODE_SEARCH_V,
          $sformatf("sv2: wedge after the zone change in zone %0d mode %0d", r.f[F_ZONE],
                    r.f[F_MODE]));
  end

  // SEARCH with a threshold that no block reaches, and timeouts
  reg_write(SA_QUAL, qual_word() | 32'hFFFF);
  reg_write(SA_CTRL, 3);
  wait_twin_event(F_EVT_SEARCH_TIMEOUT, -1, timeout);
  rise = timeout + RESTART_LOW;
  plan_after_clock(index++, rise, 60);
  wait_twin_event(F_EVT_SEARCH_TIMEOUT, timeout, timeout);
  cycles(8);
  check(timeout == rise + 64 * search_limit,
        $sformatf("sv2: timeout event in clock %0d, rise in clock %0d", timeout, rise));
  check_gate_low(timeout - 1, timeout + RESTART_LOW - 1, timeout + RESTART_LOW, "sv2 timeout");
  check_event_count(F_EVT_SAM_FOUND, 1, "sv2 threshold 0xFFFF");

  // the threshold written in mid-SEARCH applies from the next timeout's rise
  rise = timeout + RESTART_LOW;
  wait_clock(rise + rng.range(100, 900));
  reg_write(SA_QUAL, qual_word());
  written = sb.clock;
  wait_twin_event(F_EVT_SEARCH_TIMEOUT, timeout, timeout);
  rise = timeout + RESTART_LOW;
  plan_after_clock(index++, rise, 60);
  check(sb.dut_hist.events_between(F_EVT_SAM_FOUND, written, timeout) == 0,
        "sv2: SAM found before the timeout after the threshold write");
  wait_results(2);
  r = sb.dut_hist.results.size() > 1 ? sb.dut_hist.results[1] : null;
  if (r != null) begin
    check_found(r, 2, "sv2 threshold");
    check(r.f[F_MODE] == MODE_SEARCH_V && r.f[F_ZONE] == 3,
          $sformatf("sv2: wedge after the timeout mode %0d zone %0d", r.f[F_MODE], r.f[F_ZONE]));
  end
endtask

// SV3: GATE_LEAD and zone entry writes apply from the rise that takes them,
// and a lead longer than the period allows gives late rises.
task automatic test_sv3();
  int wedges = 26;
  int skip[int];
  int late_wedges[int] = '{19: 1, 20: 1, 21: 1};
  tcr_servo_result got[int];
  longint fall;
  longint rise;
  bit late;
  int lead = 2048;
  int bad_freq_index = -1;
  tcr_servo_apb_item item;
  ppm = rng.uniform(-200.0, 200.0);
  begin_session(wedges);
  for (int i = 0; i < wedges - 1; i++) begin
    // after the fall of wedge i, the rise of wedge i + 1 is known
    wait_twin_fall(fall);
    rise = expected_rise(sb.pred[sb.pred.size()-1], lead_at(sb.twin_hist.rises[sb.twin_hist.rises.size()-1]), fall, late);
    case (i)
      3: begin
        item = post_write_at(rise - 1, SA_GATE_LEAD, 2400);
        lead_write_clock.push_back(rise - 1);
        lead_write_value.push_back(2400);
      end
      5: begin
        item = post_write_at(rise - 2, SA_GATE_LEAD, 2600);
        lead_write_clock.push_back(rise - 2);
        lead_write_value.push_back(2600);
      end
      7: begin
        item = post_write_at(rise - 3, SA_GATE_LEAD, 1800);
        lead_write_clock.push_back(rise - 3);
        lead_write_value.push_back(1800);
      end
      10: begin
        wait_clock(fall + rng.range(60, int'(rise - fall) - 4));
        write_gate_lead(2200);
      end
      12: begin
        item = post_write_at(rise - 1, zone_freq_addr(0), freq_of(spc * 0.75));
        bad_freq_index = i + 2;
      end
      14: begin
        wait_clock(fall + rng.range(60, int'(rise - fall) - 4));
        reg_write(zone_freq_addr(0), freq_of(spc));
      end
      17: begin
        wait_clock(fall + rng.range(60, int'(rise - fall) - 4));
        write_gate_lead(int'(true_period()) - 1000);
      end
      19: begin
        // the rise of wedge 20 is late, so this write lands in its gate
        wait_clock(fall + rng.range(60, 200));
        write_gate_lead(2048);
      end
      default: ;
    endcase
  end
  wait_results(wedges);
  results_by_index(got);
  for (int i = 0; i < wedges; i++)
    if (i != bad_freq_index) check_train(got, i, i, "sv3", late_wedges);
  if (got.exists(bad_freq_index)) check_coasted(got[bad_freq_index], bad_freq_index, "sv3 frequency");
  check(got.exists(13) && got[13].f[F_FOUND] == 1,
        "sv3: wedge 13 did not keep the frequency it took before the write");
  check_event_count(F_EVT_LATE_GATE, 3, "sv3");
  check_gate_edges("sv3", skip);
endtask

// No gate fall between a request and the end of the wedge it lands in, then
// SEARCH RESTART_LOW clocks after the fall
function automatic void check_finish_then_search(longint request, tcr_servo_result r,
                                                 string what);
  longint fall = r.clock - RESULT_TO_FALL;
  foreach (sb.dut_hist.falls[j])
    check(!(sb.dut_hist.falls[j] > request && sb.dut_hist.falls[j] < fall),
          $sformatf("%s: gate fell in clock %0d, before the wedge's fall in clock %0d", what,
                    sb.dut_hist.falls[j], fall));
  check_gate_low(fall - 1, fall + RESTART_LOW - 1, fall + RESTART_LOW, what);
endfunction

// SV4: lost, a zone change and CTRL.search with the gate high let the TRACK
// wedge finish with its result flagged, and SEARCH rises RESTART_LOW clocks
// after the fall.
task automatic test_sv4();
  int wedges = 17;
  int missed[int] = '{3: WF_NO_SAM, 4: WF_NO_SAM, 5: WF_NO_SAM};
  int skip[int] = '{5: 1, 9: 1, 13: 1};
  tcr_servo_result got[int];
  longint enabled;
  longint sam;
  longint change;
  longint restart;
  start_disk();
  wait_out_of_reset();
  configure();
  write_zone(5, spc);
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i, missed.exists(i) ? missed[i] : 0);

  // zone change after the SAM of wedge 9
  wait_results(9);
  wait_twin_event(F_EVT_SAM_FOUND, clock_now(), sam);
  wait_clock(sam + 5);
  check(sb.twin[F_GATE] == 1, "sv4: gate low at the zone change");
  change = clock_now();
  change_zone(5, spc);

  // CTRL.search after the SAM of wedge 13
  wait_results(13);
  wait_twin_event(F_EVT_SAM_FOUND, clock_now(), sam);
  wait_clock(sam + 5);
  reg_write(SA_CTRL, 3);
  restart = sb.clock;
  wait_results(wedges);

  results_by_index(got);
  check_train(got, 0, wedges - 1, "sv4", missed);
  check_event_count(F_EVT_LOST, 1, "sv4");
  if (got.exists(5) && got.exists(6)) begin
    check(got[5].f[F_COASTED] == 1 && got[5].f[F_LOST] == 1 && got[4].f[F_LOST] == 0,
          "sv4: the third miss not flagged coasted and lost");
    check_finish_then_search(got[5].clock - 200, got[5], "sv4 lost");
    check(got[6].f[F_MODE] == MODE_SEARCH_V, "sv4: wedge 6 not found in SEARCH");
  end
  check(sb.dut_hist.events_between(F_EVT_ZONE_CHANGE, change + 1, change + 1) == 1,
        $sformatf("sv4: no evt_zone_change in clock %0d", change + 1));
  if (got.exists(9) && got.exists(10)) begin
    check(got[9].f[F_ZONE_CHANGE] == 1 && got[9].f[F_ZONE] == 0 && got[9].f[F_RESTART] == 0,
          $sformatf("sv4: wedge 9 zone_change %0d zone %0d restart %0d", got[9].f[F_ZONE_CHANGE],
                    got[9].f[F_ZONE], got[9].f[F_RESTART]));
    check_finish_then_search(change, got[9], "sv4 zone change");
    check(got[10].f[F_MODE] == MODE_SEARCH_V && got[10].f[F_ZONE] == 5,
          $sformatf("sv4: wedge 10 mode %0d zone %0d", got[10].f[F_MODE], got[10].f[F_ZONE]));
  end
  if (got.exists(13) && got.exists(14)) begin
    check(got[13].f[F_RESTART] == 1 && got[13].f[F_ZONE_CHANGE] == 0,
          $sformatf("sv4: wedge 13 restart %0d zone_change %0d", got[13].f[F_RESTART],
                    got[13].f[F_ZONE_CHANGE]));
    check_finish_then_search(restart, got[13], "sv4 CTRL.search");
    check(got[14].f[F_MODE] == MODE_SEARCH_V, "sv4: wedge 14 not found in SEARCH");
  end
  foreach (got[i])
    if (i != 9 && i != 13)
      check(got[i].f[F_ZONE_CHANGE] == 0 && got[i].f[F_RESTART] == 0,
            $sformatf("sv4: wedge %0d flagged zone_change %0d restart %0d", i,
                      got[i].f[F_ZONE_CHANGE], got[i].f[F_RESTART]));
  check_gate_edges("sv4", skip);
endtask

// Last-result words of a twin result, as the registers give them
function automatic void result_words(tcr_servo_result r, output bit [31:0] word[RESULT_WORDS]);
  foreach (word[i]) word[i] = 0;
  if (r == null) return;
  word[0] = r.f[F_FOUND] | (r.f[F_COASTED] << 1) | (r.f[F_LOST] << 2) |
      (r.f[F_ZONE_CHANGE] << 3) | (r.f[F_RESTART] << 4) | (r.f[F_PARITY_ERR] << 5) |
      (r.f[F_WEDGE_MISMATCH] << 6) | (r.f[F_ZERO_DEN] << 7) | (r.f[F_MODE] << 8) |
      (r.f[F_ZONE] << 10) | (r.f[F_REL_MIN] << 16);
  word[1] = r.f[F_TRACK] | (r.f[F_WEDGE] << 20);
  word[2] = r.f[F_A] | (r.f[F_B] << 16);
  word[3] = r.f[F_C] | (r.f[F_D] << 16);
  word[4] = 32'(signed'(r.f[F_N][16:0]));
  word[5] = 32'(signed'(r.f[F_Q][16:0]));
  word[6] = r.f[F_PES_N] | (r.f[F_PES_Q] << 16);
  word[7] = r.f[F_ANCHOR];
  word[8] = r.f[F_INTERVAL];
endfunction

// SV5: RESULT0 then RESULT1 to RESULT8, started at every offset from -12 to
// +12 clocks around srv_valid. Each set is one wedge's result, the new one
// from offset 0 on.
task automatic test_sv5();
  int wedges = 45;
  bit covered[int];
  longint sam;
  longint delta = -1;
  int left = 25;
  period_cells = 800;
  begin_session(wedges);
  wait_results(2);
  while (left > 0 && sb.twin_hist.results.size() < wedges - 1) begin
    int offset = -12;
    int delivered = sb.twin_hist.results.size();
    longint start;
    longint valid;
    bit [31:0] word[RESULT_WORDS];
    bit [31:0] expected_old[RESULT_WORDS];
    bit [31:0] expected_new[RESULT_WORDS];
    bit [31:0] rdata;
    bit error;
    while (covered.exists(offset)) offset++;
    wait_twin_event(F_EVT_SAM_FOUND, clock_now(), sam);
    if (delta < 0) begin
      // learn the SAM-to-result distance on this wedge
      while (sb.twin_hist.results.size() == delivered) @(posedge clk);
      delta = sb.twin_hist.results[delivered].clock - sam;
      continue;
    end
    start = sam + delta + offset;
    reg_access(1'b0, SA_RESULT0, 0, 0, start, word[0], error);
    for (int w = 1; w < RESULT_WORDS; w++)
      reg_access(1'b0, int'(SA_RESULT0) + 4 * w, 0, 0, -1, word[w], error);
    while (sb.twin_hist.results.size() == delivered) @(posedge clk);
    valid = sb.twin_hist.results[delivered].clock;
    delta = valid - sam;
    offset = int'(start - valid);
    result_words(sb.twin_hist.results[delivered-1], expected_old);
    result_words(sb.twin_hist.results[delivered], expected_new);
    for (int w = 0; w < RESULT_WORDS; w++)
      check(word[w] == (offset >= 0 ? expected_new[w] : expected_old[w]),
            $sformatf("sv5: offset %0d word %0d reads 0x%08h, %s result 0x%08h", offset, w,
                      word[w], offset >= 0 ? "new" : "old",
                      offset >= 0 ? expected_new[w] : expected_old[w]));
    if (offset >= -12 && offset <= 12 && !covered.exists(offset)) begin
      covered[offset] = 1'b1;
      left--;
    end
  end
  check(left == 0, $sformatf("sv5: %0d offsets not reached", left));
endtask

// Zone changes in SEARCH, the second one before the restart's rise, retune
// the ADC clock. The wedges that follow are found with the last zone.
task automatic test_zone_search();
  int wedges = 6;
  longint enabled;
  longint first;
  longint second;
  tcr_servo_result got[int];
  int none[int];
  start_disk();
  wait_out_of_reset();
  configure();
  write_zone(1, 10.0);
  write_zone(2, 6.0);
  enable(enabled);
  wait_clock(enabled + 200);
  first = clock_now();
  change_zone(1, 10.0);
  cycles(2);
  second = clock_now();
  change_zone(2, 6.0);
  cycles(2);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i);
  wait_results(wedges);
  check_event_count(F_EVT_ZONE_CHANGE, 2, "zone search");
  check(sb.dut_hist.events_between(F_EVT_ZONE_CHANGE, first + 1, first + 1) == 1 &&
        sb.dut_hist.events_between(F_EVT_ZONE_CHANGE, second + 1, second + 1) == 1,
        "zone search: evt_zone_change not one clock after each change");
  check_gate_low(first, second + RESTART_LOW, second + RESTART_LOW + 1, "zone search");
  results_by_index(got);
  check_train(got, 0, wedges - 1, "zone search", none);
  foreach (got[i])
    check(got[i].f[F_ZONE] == 2 && got[i].f[F_MODE] == (i == 0 ? MODE_SEARCH_V : MODE_TRACK_V),
          $sformatf("zone search: wedge %0d zone %0d mode %0d", i, got[i].f[F_ZONE],
                    got[i].f[F_MODE]));
endtask

// TRACK zone changes, with the gate low between wedges 4 and 5 (restart at
// once) and with it high in wedge 9 (the wedge finishes first).
task automatic test_zone_track();
  int wedges = 14;
  int skip[int] = '{4: 1, 9: 1};
  int exempt[int] = '{9: 1};
  longint low_change;
  longint high_change;
  longint sam;
  tcr_servo_result got[int];
  open_session();
  write_zone(1, 10.0);
  start_train(wedges);
  wait_results(5);
  cycles(20);
  check(sb.twin[F_GATE] == 0, "zone track: gate high after the result");
  low_change = clock_now();
  change_zone(1, 10.0);
  wait_results(9);
  wait_twin_event(F_EVT_SAM_FOUND, clock_now(), sam);
  wait_clock(sam + 5);
  high_change = clock_now();
  change_zone(0, 8.0);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "zone track", exempt);
  check_gate_low(low_change, low_change + RESTART_LOW, low_change + RESTART_LOW + 1,
                 "zone track, gate low");
  if (got.exists(5)) check(got[5].f[F_MODE] == MODE_SEARCH_V && got[5].f[F_ZONE] == 1,
                           "zone track: wedge 5 not found in SEARCH in zone 1");
  if (got.exists(9) && got.exists(10)) begin
    check(got[9].f[F_FOUND] == 1 && got[9].f[F_ZONE_CHANGE] == 1 && got[9].f[F_ZONE] == 1,
          $sformatf("zone track: wedge 9 found %0d zone_change %0d zone %0d", got[9].f[F_FOUND],
                    got[9].f[F_ZONE_CHANGE], got[9].f[F_ZONE]));
    check_finish_then_search(high_change, got[9], "zone track, gate high");
    check(got[10].f[F_MODE] == MODE_SEARCH_V && got[10].f[F_ZONE] == 0,
          "zone track: wedge 10 not found in SEARCH in zone 0");
  end
  foreach (got[i])
    if (i != 9) check(got[i].f[F_ZONE_CHANGE] == 0, $sformatf("zone track: wedge %0d flagged", i));
  check_event_count(F_EVT_ZONE_CHANGE, 2, "zone track");
  check_gate_edges("zone track", skip);
endtask

// CTRL.enable cleared in mid-wedge and with a result in flight
task automatic test_enable_clear();
  int wedges = 16;
  longint cleared;
  longint enabled;
  longint sam;
  longint fall;
  int in_flight;
  tcr_servo_result got[int];
  open_session();
  write_zone(1, spc);
  start_train(wedges);

  // mid-wedge, after the SAM of wedge 3
  wait_results(3);
  wait_twin_event(F_EVT_SAM_FOUND, clock_now(), sam);
  wait_clock(sam + 5);
  reg_write(SA_CTRL, 0);
  cleared = sb.clock;
  cycles(300);
  check(sb.dut_hist.falls.size() > 0 && sb.dut_hist.falls[sb.dut_hist.falls.size()-1] == cleared + 1,
        $sformatf("enable: gate not low from clock %0d", cleared + 1));
  check(sb.dut_hist.result_after(cleared) == null, "enable: result after the clear");
  for (int e = F_EVT_FIRST; e < F_EVT_FIRST + 7; e++)
    check(sb.dut_hist.events_between(e, cleared + 1, clock_now()) == 0,
          $sformatf("enable: %s while IDLE", FIELD_NAME[e]));

  // requests while IDLE
  change_zone(1, spc);
  cycles(4);
  reg_write(SA_CTRL, 2);
  cycles(20);
  check_no_event(F_EVT_ZONE_CHANGE, "enable, IDLE");
  foreach (sb.dut_hist.rises[j])
    check(sb.dut_hist.rises[j] <= cleared, "enable: gate rose while IDLE");
  begin
    bit [31:0] status;
    reg_read(SA_STATUS, status);
    check(status[2:0] == 0, $sformatf("enable: STATUS 0x%08h while IDLE", status));
  end

  // again, and a clear with a result in flight
  enable(enabled);
  cycles(8);
  check_gate_low(cleared, enabled + RESTART_LOW, enabled + RESTART_LOW + 1, "enable");
  wait_results(6);
  wait_twin_fall(fall);
  in_flight = sb.twin_hist.results.size();
  wait_clock(fall + 20);
  reg_write(SA_CTRL, 0);
  cleared = sb.clock;
  cycles(100);
  check(sb.dut_hist.result_after(cleared) == null, "enable: result in flight delivered");
  reg_write(SA_CTRL, 1);
  wait_results(in_flight + 3);
  results_by_index(got);
  check(!got.exists(3), "enable: result for wedge 3");
  foreach (got[i]) check_found(got[i], i, "enable");
endtask

// CTRL.search in mid-wedge in SEARCH and between wedges in TRACK
task automatic test_ctrl_search();
  int wedges = 12;
  longint enabled;
  longint restart;
  tcr_servo_result got[int];
  int none[int];
  start_disk();
  wait_out_of_reset();
  configure();
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i);

  // in the preamble of wedge 0
  wait_clock(sam_sample(0) / 8 - 60);
  reg_write(SA_CTRL, 3);
  restart = sb.clock;
  cycles(8);
  check_gate_low(restart, restart + RESTART_LOW, restart + RESTART_LOW + 1, "search, SEARCH");
  expect_reg(SA_CTRL, 1, "search, CTRL");

  // between wedges 4 and 5 in TRACK
  wait_results(4);
  cycles(30);
  reg_write(SA_CTRL, 3);
  restart = sb.clock;
  cycles(8);
  check_gate_low(restart, restart + RESTART_LOW, restart + RESTART_LOW + 1, "search, TRACK");
  wait_results(sb.twin_hist.results.size() + 4);
  results_by_index(got);
  foreach (got[i]) begin
    check_found(got[i], i, "search");
    check(got[i].f[F_WEDGE_MISMATCH] == 0 && got[i].f[F_RESTART] == 0,
          $sformatf("search: wedge %0d flagged", i));
  end
  foreach (got[i])
    if (got[i].clock > restart) begin
      check(got[i].f[F_MODE] == MODE_SEARCH_V,
            $sformatf("search: wedge %0d after the restart in mode %0d", i, got[i].f[F_MODE]));
      break;
    end
endtask

// A FORMAT write in mid-wedge applies from the next rise, and one written in
// the clock before a rise from the rise after it.
task automatic test_reg_writes();
  int wedges = 10;
  longint sam;
  longint fall;
  longint rise;
  bit late;
  int reference;
  tcr_servo_result got[int];
  tcr_servo_apb_item item;
  int exempt[int] = '{5: 1, 6: 1};
  int none[int];
  begin_session(wedges);
  wait_results(4);
  wait_twin_event(F_EVT_SAM_FOUND, clock_now(), sam);
  wait_clock(sam + 5);
  pad_cells += 8;
  reg_write(SA_FORMAT, format_word());
  pad_cells -= 8;
  reg_write(SA_WINDOW, window_word());
  wait_twin_fall(fall);
  wait_twin_fall(fall);
  rise = expected_rise(sb.pred[sb.pred.size()-1], gate_lead, fall, late);
  item = post_write_at(rise - 1, SA_FORMAT, format_word());
  void'(post_write_at(rise + 1, SA_QUAL, qual_word()));
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "writes", exempt);
  if (got.exists(3) && got.exists(4) && got.exists(5) && got.exists(6) && got.exists(7)) begin
    reference = burst_sum(got[3]);
    check(burst_sum(got[4]) * 10 > reference * 9 && burst_sum(got[7]) * 10 > reference * 9,
          "writes: bursts of wedge 4 or 7 off with the written PAD");
    check(burst_sum(got[5]) * 10 < reference * 9 && burst_sum(got[6]) * 10 < reference * 9,
          $sformatf("writes: burst sums %0d and %0d of wedges 5 and 6 with PAD + 8, %0d before",
                    burst_sum(got[5]), burst_sum(got[6]), reference));
  end
  check_gate_edges("writes", none);
endtask

// A lead longer than the period allows gives late rises at the earliest
// clock after the fall.
task automatic test_late_gate();
  int wedges = 11;
  int exempt[int] = '{4: 1, 5: 1, 6: 1, 7: 1, 8: 1};
  int none[int];
  tcr_servo_result got[int];
  begin_session(wedges);
  wait_results(3);
  cycles(20);
  write_gate_lead(int'(true_period()) - 1000);
  wait_results(7);
  cycles(20);
  write_gate_lead(gate_lead);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "late", exempt);
  check_event_count(F_EVT_LATE_GATE, 5, "late");
  check_gate_edges("late", none);
endtask

// SAM_ERRORS 2 takes SAMs with up to two bit errors and misses one with
// three, and SAM_ERRORS 3 acts as 2.
task automatic test_sam_errors();
  int wedges = 14;
  int errors[int] = '{0: 2, 2: 1, 3: 2, 5: 3, 8: 2, 10: 3};
  int missed[int] = '{5: 1, 10: 1};
  int none[int];
  longint enabled;
  tcr_servo_result got[int];
  sam_errors_max = 2;
  open_session();
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++)
    plan(i, errors.exists(i) ? WF_SAM_ERRORS : 0, errors.exists(i) ? errors[i] : 0);

  // SAM_ERRORS 3 from the rise of wedge 7 on
  wait_results(7);
  cycles(20);
  sam_errors_max = 3;
  reg_write(SA_QUAL, qual_word());
  wait_results(wedges);

  results_by_index(got);
  check_train(got, 0, wedges - 1, "sam errors", missed);
  foreach (missed[i])
    if (got.exists(i)) begin
      check_coasted(got[i], i, "sam errors");
      check(got[i].f[F_WEDGE] == 32'(w_number[i]),
            $sformatf("sam errors: coasted wedge %0d srv_wedge %0d, expected %0d", i,
                      got[i].f[F_WEDGE], w_number[i]));
    end
  if (got.exists(0)) check(got[0].f[F_MODE] == MODE_SEARCH_V, "sam errors: wedge 0 not found in SEARCH");
  check_event_count(F_EVT_MISS, 2, "sam errors");
  check_no_event(F_EVT_LOST, "sam errors");
  check_gate_edges("sam errors", none);
endtask

// CTRL.search and a clear of CTRL.enable in SEARCH, each with the gate low
// and with it high, then a train found from the last enable
task automatic test_enable_search();
  int wedges = 4;
  longint enabled;
  longint written;
  longint cleared;
  tcr_servo_result got[int];
  int none[int];
  bit [31:0] status;
  open_session();

  // CTRL.search in the low gate of the enable's restart
  enable(enabled);
  written = enabled + 3;
  reg_write_at(written, SA_CTRL, 3);
  cycles(RESTART_LOW + 4);
  check_gate_low(enabled, written + RESTART_LOW, written + RESTART_LOW + 1, "enable search, gate low");

  // CTRL.search with the gate high, and a clear two clocks later with it low
  wait_clock(written + 100);
  check(sb.twin[F_GATE] == 1, "enable search: gate low in SEARCH");
  written = clock_now() + 3;
  reg_write_at(written, SA_CTRL, 3);
  cleared = written + 2;
  reg_write_at(cleared, SA_CTRL, 0);
  cycles(100);
  check(sb.dut_hist.falls.size() > 0 && sb.dut_hist.falls[sb.dut_hist.falls.size()-1] == written + 1,
        $sformatf("enable search: gate not low from clock %0d", written + 1));
  check_gate_low(written, clock_now(), -1, "enable search, cleared with the gate low");
  reg_read(SA_STATUS, status);
  check(status[2:0] == 0, $sformatf("enable search: STATUS 0x%08h after the clear", status));

  // clear with the gate high
  enable(enabled);
  wait_clock(enabled + 200);
  check(sb.twin[F_GATE] == 1, "enable search: gate low before the clear");
  cleared = clock_now() + 3;
  reg_write_at(cleared, SA_CTRL, 0);
  cycles(100);
  check(sb.dut_hist.falls.size() > 0 && sb.dut_hist.falls[sb.dut_hist.falls.size()-1] == cleared + 1,
        $sformatf("enable search: gate not low from clock %0d", cleared + 1));
  check_gate_low(cleared, clock_now(), -1, "enable search, cleared with the gate high");
  for (int e = F_EVT_FIRST; e < F_EVT_FIRST + 7; e++)
    check_no_event(e, "enable search, before the train");

  // train
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "enable search", none);
  if (got.exists(0)) check(got[0].f[F_MODE] == MODE_SEARCH_V, "enable search: wedge 0 not found in SEARCH");
endtask

// CTRL.ENABLE AT THE GRAY FIELD'S END
// At exactly 8 samples per cell every window ends 3 samples after its anchor
// and the bits are 16 samples apart, so bit k of the Gray field (k = 1 to 31)
// ends in the clock that holds sample A + 3 + 16k.
function automatic longint gray_bit_clock(longint anchor, int bit_number);
  return (anchor + 3 + 16 * bit_number) / 8;
endfunction

// One SEARCH wedge from a fresh reset, with CTRL.enable cleared by a write
// whose access phase is the given clock (none below 0). The first run starts
// on the disk that the test opened, and later ones repeat its samples.
task automatic enable_gray_run(bit again, longint clear_at, longint wait_until,
                               output longint enabled);
  if (again) restart_disk();
  configure();
  rng = new(seed * 5 + 11);
  place_disk(1200);
  wedge_base = 9;
  plan(0);
  plan(1);
  enable(enabled);
  if (clear_at >= 0) begin
    wait_clock(clear_at - 3);
    reg_write_at(clear_at, SA_CTRL, 0);
  end
  wait_clock(wait_until);
endtask

task automatic test_enable_gray();
  longint enabled;
  longint sam;
  longint window_end;
  longint anchor;
  longint last_bit;
  longint result_clock;
  longint first;
  longint last;
  tcr_servo_result r;
  max_cycles = 30_000;
  start_disk();
  wait_out_of_reset();

  // reference run
  enable_gray_run(1'b0, -1, 0, enabled);
  wait_results(1);
  r   = sb.twin_hist.results[0];
  sam = sb.twin_hist.last_event(F_EVT_SAM_FOUND);
  check(sb.twin_hist.count(F_EVT_SAM_FOUND) == 1 && r.f[F_MODE] == MODE_SEARCH_V,
        $sformatf("enable gray: %0d SAMs, mode %0d, expected one SAM in SEARCH",
                  sb.twin_hist.count(F_EVT_SAM_FOUND), r.f[F_MODE]));
  check_found(r, 0, "enable gray, reference");
  anchor = longint'(r.f[F_ANCHOR]);
  result_clock = r.clock;
  window_end = sam - SAM_LATENCY;
  check(gray_bit_clock(anchor, 0) == window_end,
        $sformatf("enable gray: SAM window ends in clock %0d, anchor %0d gives %0d", window_end,
                  anchor, gray_bit_clock(anchor, 0)));
  last_bit = gray_bit_clock(anchor, 31);
  $display("enable gray: SAM window end %0d, Gray bit 31 in clock %0d, result %0d", window_end,
           last_bit, result_clock);

  // clears from the 27th bit to 8 clocks after the last
  first = gray_bit_clock(anchor, 27);
  last  = last_bit + 8;
  for (longint c = first; c <= last; c++) begin
    string what = $sformatf("enable gray, cleared in clock %0d (%0d after bit 31)", c,
                            c - last_bit);
    enable_gray_run(1'b1, c, (result_clock > c + 100 ? result_clock : c + 100) + 40, enabled);
    check(sb.dut_hist.events_between(F_EVT_SAM_FOUND, sam, sam) == 1 &&
          sb.dut_hist.count(F_EVT_SAM_FOUND) == 1,
          $sformatf("%s: evt_sam_found not in clock %0d alone", what, sam));
    check(sb.dut_hist.rises.size() == 1 && sb.dut_hist.rises[0] == enabled + RESTART_LOW + 1,
          $sformatf("%s: %0d gate rises, expected one in clock %0d", what,
                    sb.dut_hist.rises.size(), enabled + RESTART_LOW + 1));
    check(sb.dut_hist.falls.size() == 1 && sb.dut_hist.falls[0] == c + 1,
          $sformatf("%s: %0d gate falls, the first in clock %0d, expected one in clock %0d", what,
                    sb.dut_hist.falls.size(), sb.dut_hist.falls.size() > 0 ?
                    sb.dut_hist.falls[0] : -1, c + 1));
    check(sb.dut_hist.result_after(c) == null, $sformatf("%s: result after the clear", what));
    for (int e = F_EVT_FIRST; e < F_EVT_FIRST + 7; e++)
      check(sb.dut_hist.events_between(e, c + 1, clock_now()) == 0,
            $sformatf("%s: %s after the clear", what, FIELD_NAME[e]));
  end
endtask

// The lowest cell rate with the zone entry's F programmed below its range,
// bursts of 248 cells, QUAL_COUNT 1 (acts as 2) and MISS_LIMIT 0 (acts as 1),
// so the one missing SAM is lost.
task automatic test_low_rate();
  int wedges = 8;
  int missed[int] = '{4: WF_NO_SAM};
  int skip[int] = '{4: 1};
  longint enabled;
  tcr_servo_result got[int];
  spc = 16.0;
  burst_cells = 248;
  gate_lead = 2600;
  qual_count = 1;
  miss_limit = 0;
  open_session();
  reg_write(zone_freq_addr(zone), freq_of(20.0));
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i, missed.exists(i) ? missed[i] : 0);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "low rate", missed);
  if (got.exists(4) && got.exists(5)) begin
    check_coasted(got[4], 4, "low rate");
    check(got[4].f[F_LOST] == 1, "low rate: the first miss not lost at MISS_LIMIT 0");
    check(got[5].f[F_MODE] == MODE_SEARCH_V && got[5].f[F_INTERVAL] == 0,
          $sformatf("low rate: wedge 5 after the lost wedge srv_mode %0d interval %0d",
                    got[5].f[F_MODE], got[5].f[F_INTERVAL]));
  end
  check_event_count(F_EVT_MISS, 1, "low rate");
  check_event_count(F_EVT_LOST, 1, "low rate");
  check_gate_edges("low rate", skip);
endtask

// ZONE_PERIOD written far below the disk's period puts every floor(P) of
// the TRACK run before the earliest rise. Each rise is late, each wedge
// coasts from its rise, the third is lost and SEARCH finds the next wedge.
task automatic test_late_coast();
  int wedges = 3;
  int short_period = 1000;
  longint enabled;
  open_session();
  reg_write(zone_period_addr(zone), 32'(short_period * 256));
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i);
  wait_results((1 + miss_limit) * wedges);
  for (int k = 0; k < sb.dut_hist.results.size(); k++) begin
    tcr_servo_result r = sb.dut_hist.results[k];
    int step = k % (1 + miss_limit);
    string what = $sformatf("late coast, result %0d", k);
    if (step == 0) begin
      check_found(r, k / (1 + miss_limit), what);
      check(r.f[F_MODE] == MODE_SEARCH_V && r.f[F_INTERVAL] == 0,
            $sformatf("%s: srv_mode %0d interval %0d", what, r.f[F_MODE], r.f[F_INTERVAL]));
    end else begin
      check_coasted(r, k, what);
      check(r.f[F_LOST] == 32'(step == miss_limit),
            $sformatf("%s: srv_lost %0d", what, r.f[F_LOST]));
      check(r.f[F_ANCHOR] == sb.dut_hist.results[k-1].f[F_ANCHOR] + 32'(short_period),
            $sformatf("%s: anchor %0d, %0d before", what, r.f[F_ANCHOR],
                      sb.dut_hist.results[k-1].f[F_ANCHOR]));
    end
  end
  check_event_count(F_EVT_LATE_GATE, miss_limit * wedges, "late coast");
  check_event_count(F_EVT_LOST, wedges, "late coast");
endtask

// QUAL_COUNT 12 acts as 8. PRE 172 holds the 8 blocks that this needs but
// not 12, so the wedges are found only through the clamp.
task automatic test_qual_long();
  int wedges = 4;
  longint enabled;
  tcr_servo_result got[int];
  int none[int];
  pre_cells = 172;
  qual_count = 12;
  sam_search = 110;
  open_session();
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "qual long", none);
  check_no_event(F_EVT_MISS, "qual long");
  check_gate_edges("qual long", none);
endtask

// Parity and wedge-number errors across a WEDGE_COUNT wrap
task automatic test_parity_wedge();
  int wedges = 14;
  int exempt[int] = '{6: 1, 9: 1, 11: 1};
  longint enabled;
  tcr_servo_result got[int];
  wedge_count = 200;
  open_session();
  enable(enabled);
  place_disk(700);
  wedge_base = wedge_count - 4;
  for (int i = 0; i < wedges; i++)
    if (i == 6) plan(i, WF_PARITY);
    else if (i == 9) plan(i, 0, 0, (wedge_base + i + 3) % wedge_count);
    else if (i == 11) plan(i, WF_PARITY, 0, (wedge_base + i + 5) % wedge_count);
    else plan(i);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "parity", exempt);
  if (got.exists(6) && got.exists(9) && got.exists(11)) begin
    check(got[6].f[F_PARITY_ERR] == 1 && got[6].f[F_WEDGE_MISMATCH] == 0,
          "parity: wedge 6 not flagged as a parity error alone");
    check(got[9].f[F_PARITY_ERR] == 0 && got[9].f[F_WEDGE_MISMATCH] == 1 &&
          got[9].f[F_WEDGE] == 32'(w_number[9]),
          "parity: wedge 9 not flagged as a wedge-number mismatch");
    check(got[11].f[F_PARITY_ERR] == 1 && got[11].f[F_WEDGE_MISMATCH] == 0,
          "parity: wedge 11 with both errors checked for its number");
  end
  counters_by_hand("parity", 2);
endtask

// Wedges written without bursts give zero denominators.
task automatic test_zero_den();
  int wedges = 8;
  int erased[int] = '{3: 1, 4: 1};
  longint enabled;
  tcr_servo_result got[int];
  snr_db = 200.0;
  open_session();
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) plan(i, erased.exists(i) ? WF_NO_BURSTS : 0);
  wait_results(wedges);
  results_by_index(got);
  check_train(got, 0, wedges - 1, "zero_den", erased);
  foreach (erased[i])
    if (got.exists(i)) begin
      check_found(got[i], i, "zero_den");
      check(got[i].f[F_ZERO_DEN] == 1 && got[i].f[F_B] == 0 && got[i].f[F_C] == 0,
            $sformatf("zero_den: erased wedge %0d zero_den %0d B %0d C %0d", i,
                      got[i].f[F_ZERO_DEN], got[i].f[F_B], got[i].f[F_C]));
      if (got[i].f[F_A] + got[i].f[F_B] == 0)
        check(got[i].f[F_PES_N] == 0, $sformatf("zero_den: wedge %0d PES_N not 0", i));
      if (got[i].f[F_C] + got[i].f[F_D] == 0)
        check(got[i].f[F_PES_Q] == 0, $sformatf("zero_den: wedge %0d PES_Q not 0", i));
    end
endtask

// PES against the float model's, over off-track positions. With a table
// each point prints a line.
task automatic pes_run(real points[$], int per_point, bit print_table, real tolerance);
  int wedges = 1 + points.size() * per_point;
  longint enabled;
  real design_n[$];
  real design_q[$];
  real float_n[$];
  real float_q[$];
  snr_db = 40.0;
  open_session();
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) begin
    plan(i);
    set_offtrack(i, i == 0 ? 0.0 : points[(i - 1) / per_point]);
  end
  for (int k = 0; k < wedges; k++) begin
    tcr_servo_result r;
    int i;
    wait_results(k + 1);
    r = sb.twin_hist.results[k];
    i = index_of(r);
    if (i < 1) continue;
    design_n.push_back(pes_fraction(r.f[F_PES_N]));
    design_q.push_back(pes_fraction(r.f[F_PES_Q]));
    float_n.push_back(tcr_sv_float_pes_n(w_offtrack[i]));
    float_q.push_back(tcr_sv_float_pes_q(w_offtrack[i]));
    check(r.f[F_FOUND] == 1, $sformatf("pes: wedge %0d not found", i));
  end
  if (design_n.size() != wedges - 1) begin
    fail($sformatf("pes: %0d of %0d wedges measured", design_n.size(), wedges - 1));
    return;
  end
  foreach (points[p]) begin
    real sum[4] = '{0.0, 0.0, 0.0, 0.0};
    for (int j = p * per_point; j < (p + 1) * per_point; j++) begin
      sum[0] += design_n[j];
      sum[1] += design_q[j];
      sum[2] += float_n[j];
      sum[3] += float_q[j];
    end
    foreach (sum[j]) sum[j] /= real'(per_point);
    if (print_table)
      $display("SERVO PES offtrack %s pes_n %s pes_q %s float_n %s float_q %s diff_n %s diff_q %s",
               signed_text(points[p], 2), signed_text(sum[0], 5), signed_text(sum[1], 5),
               signed_text(sum[2], 5), signed_text(sum[3], 5), signed_text(sum[0] - sum[2], 5),
               signed_text(sum[1] - sum[3], 5));
    if (tolerance > 0.0)
      check(sum[0] - sum[2] < tolerance && sum[2] - sum[0] < tolerance &&
            sum[1] - sum[3] < tolerance && sum[3] - sum[1] < tolerance,
            $sformatf("pes: offtrack %s PES %s %s, float model %s %s", signed_text(points[p], 2),
                      signed_text(sum[0], 4), signed_text(sum[1], 4), signed_text(sum[2], 4),
                      signed_text(sum[3], 4)));
  end
endtask

task automatic test_pes_sweep();
  pes_run('{-0.5, -0.25, 0.0, 0.25, 0.5}, 2, 1'b0, 0.05);
endtask

task automatic test_servo_pes();
  real points[$];
  for (int p = -10; p <= 10; p++) points.push_back(real'(p) * 0.05);
  period_cells = 900;
  max_cycles = 120_000;
  pes_run(points, 3, 1'b1, 0.0);
endtask

// Expected reset values of the registers that a test can read back
task automatic expect_reset_values(string what);
  expect_reg(SA_ID, SERVO_ID, what);
  expect_reg(SA_CTRL, 0, what);
  expect_reg(SA_STATUS, 0, what);
  expect_reg(SA_PERIOD_EST, 0, what);
  expect_reg(SA_FORMAT, SR_FORMAT, what);
  expect_reg(SA_SAM, SR_SAM, what);
  expect_reg(SA_QUAL, SR_QUAL, what);
  expect_reg(SA_WINDOW, SR_WINDOW, what);
  expect_reg(SA_GATE_LEAD, SR_GATE_LEAD, what);
  expect_reg(SA_EVENTS, 0, what);
  for (int a = SA_CNT_WEDGES; a <= SA_CNT_LOST; a += 4) expect_reg(a, 0, what);
  for (int w = 0; w < RESULT_WORDS; w++) expect_reg(int'(SA_RESULT0) + 4 * w, 0, what);
  expect_reg(SA_TB_HI, 0, what);
  for (int z = 0; z < 16; z++) begin
    expect_reg(zone_freq_addr(z), SR_ZONE_FREQ, what);
    expect_reg(zone_period_addr(z), SR_ZONE_PERIOD, what);
  end
endtask

// Reset in mid-wedge and with a result in flight
task automatic test_reset_wedge();
  int wedges = 16;
  longint sam;
  longint fall;
  longint enabled;
  tcr_servo_result got[int];
  begin_session(wedges);
  wait_results(3);
  wait_twin_event(F_EVT_SAM_FOUND, clock_now(), sam);
  wait_clock(sam + 20);
  reset_for(3);
  cycles(50);
  check(sb.dut_hist.rises.size() == 0 && sb.dut_hist.results.size() == 0,
        "reset: gate or result after a reset in mid-wedge");
  expect_reset_values("after a reset in mid-wedge");
  configure();
  enable(enabled);
  wait_results(2);
  results_by_index(got);
  foreach (got[i]) check_found(got[i], i, "reset, first");
  check(!got.exists(3), "reset: result for the wedge cut by reset");
  if (got.size() > 0) check(sb.dut_hist.results[0].f[F_MODE] == MODE_SEARCH_V,
                            "reset: first wedge after reset not in SEARCH");

  wait_twin_fall(fall);
  wait_clock(fall + 20);
  reset_for(2);
  cycles(100);
  check(sb.dut_hist.results.size() == 0, "reset: result in flight before after reset");
  expect_reg(SA_CNT_WEDGES, 0, "reset with a result in flight");
  configure();
  enable(enabled);
  wait_results(2);
  results_by_index(got);
  foreach (got[i]) check_found(got[i], i, "reset, second");
endtask

// APB accesses whose access phase is clock 0
task automatic access_at_clock0(bit write, int addr, bit [31:0] data, output bit [31:0] rdata);
  tcr_servo_apb_item item = new();
  @(posedge clk);
  driver.reset_left = 3;
  item.write = write;
  item.addr = SERVO_APB_ADDR_W'(addr);
  item.data = data;
  item.strb = 4'hF;
  item.at_cycle = bus.cycle + 3;
  driver.queue.push_back(item);
  while (!item.done) @(posedge clk);
  check(item.clock == 0, $sformatf("first access: access phase in clock %0d", item.clock));
  check(!item.error, $sformatf("first access: pslverr at 0x%03h", addr));
  rdata = item.rdata;
  clear_history();
endtask

task automatic test_first_access();
  bit [31:0] value;
  start_disk();
  wait_out_of_reset();
  access_at_clock0(1'b0, SA_ID, 0, value);
  check(value == SERVO_ID, $sformatf("first access: ID 0x%08h", value));
  access_at_clock0(1'b0, SA_FORMAT, 0, value);
  check(value == SR_FORMAT, $sformatf("first access: FORMAT 0x%08h after reset", value));
  access_at_clock0(1'b1, SA_GATE_LEAD, 32'h1234, value);
  expect_reg(SA_GATE_LEAD, 32'h1234, "first access, write");
  access_at_clock0(1'b1, SA_CTRL, 1, value);
  cycles(RESTART_LOW + 4);
  check(sb.dut_hist.rises.size() == 1 && sb.dut_hist.rises[0] == RESTART_LOW + 1,
        "first access: CTRL.enable written in clock 0 did not raise the gate in clock 5");
  access_at_clock0(1'b0, SA_TB_LO, 0, value);
  check(value == 0, $sformatf("first access: TB_LO 0x%08h in clock 0", value));
  begin
    longint at = clock_now() + 10;
    reg_read_at(at, SA_TB_LO, value);
    check(value == 32'(8 * at), $sformatf("TB_LO 0x%08h in clock %0d", value, at));
  end
endtask

// Counters, sticky events, and the rules where a clear meets an increment
task automatic test_counters();
  int wedges = 14;
  longint enabled;
  longint fall;
  longint valid;
  longint change;
  bit [31:0] value;
  tcr_servo_apb_item item;
  miss_limit = 2;
  open_session();
  write_zone(1, spc);
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++)
    plan(i, i == 4 ? WF_PARITY : (i == 7 || i == 8) ? WF_NO_SAM : 0);
  wait_results(wedges - 2);
  cycles(20);
  change = clock_now();
  change_zone(1, spc);
  wait_results(wedges);
  cycles(20);
  counters_by_hand("counters");
  expect_reg(SA_CNT_WEDGES, wedges, "counters, wedges");
  expect_reg(SA_CNT_SAMS, wedges - 2, "counters, SAMs");
  expect_reg(SA_CNT_MISSES, 2, "counters, misses");
  expect_reg(SA_CNT_PARITY, 1, "counters, parity");
  expect_reg(SA_CNT_LOST, 1, "counters, lost");
  expect_reg(SA_EVENTS, 32'h4F, "counters, sticky events");
  reg_write(SA_EVENTS, 32'h4, 4'h0);
  expect_reg(SA_EVENTS, 32'h4B, "counters, W1C of miss");
  reg_write(SA_EVENTS, 32'h7F);
  expect_reg(SA_EVENTS, 0, "counters, W1C of all");
  reg_write(SA_CNT_SAMS, 32'h0, 4'h0);
  expect_reg(SA_CNT_SAMS, 0, "counters, cleared");

  // clear in the clock of the increment
  plan(wedges, 0);
  plan(wedges + 1, 0);
  wait_twin_fall(fall);
  valid = fall + RESULT_TO_FALL;
  item = post_write_at(valid, SA_CNT_WEDGES, 32'hFFFF_FFFF);
  while (!item.done) @(posedge clk);
  check(sb.twin_hist.results[sb.twin_hist.results.size()-1].clock == valid,
        "counters: result not in the clock of the clear");
  expect_reg(SA_CNT_WEDGES, 0, "counters, clear meets increment");

  // W1C in the clock of the event
  wait_twin_fall(fall);
  valid = fall + RESULT_TO_FALL;
  item = post_write_at(valid, SA_EVENTS, 32'h2);
  while (!item.done) @(posedge clk);
  expect_reg(SA_EVENTS, 32'h3, "counters, W1C meets the result event");
  expect_reg(SA_CNT_WEDGES, 1, "counters, after the clear");
endtask

// Undefined and misaligned addresses give pslverr and change nothing.
task automatic test_apb_errors();
  int bad[$] = '{'h044, 'h048, 'h07C, 'h0A4, 'h0C0, 'h0FC, 'h180, 'h200, 'h3FC, 'h001, 'h006,
                 'h013, 'h083, 'h101, 'h106, 'h005};
  start_disk();
  wait_out_of_reset();
  foreach (bad[i]) begin
    bit [31:0] rdata;
    bit error;
    reg_access(1'b0, bad[i], 0, 0, -1, rdata, error);
    check(error, $sformatf("apb: no pslverr on a read of 0x%03h", bad[i]));
    reg_access(1'b1, bad[i], 32'hFFFF_FFFF, 4'hF, -1, rdata, error);
    check(error, $sformatf("apb: no pslverr on a write of 0x%03h", bad[i]));
  end
  begin
    bit [31:0] rdata;
    bit error;
    reg_access(1'b1, SA_ID, 32'h0, 4'hF, -1, rdata, error);
    check(!error, "apb: pslverr on a write of ID");
    reg_access(1'b1, SA_STATUS, 32'hFFFF_FFFF, 4'hF, -1, rdata, error);
    check(!error, "apb: pslverr on a write of STATUS");
  end
  cycles(10);
  check(sb.dut_hist.rises.size() == 0, "apb: gate rose after a misaligned CTRL write");
  expect_reset_values("apb, after refused writes");
endtask

// Reset values, field masks, strobes and the timebase
task automatic test_registers();
  int rw[$] = '{SA_FORMAT, SA_SAM, SA_QUAL, SA_WINDOW, SA_GATE_LEAD};
  bit [31:0] mask[$] = '{32'h00FF_FFFF, 32'h03FF_FFFF, 32'hFF3F_FFFF, 32'hFFFF_FFFF, 32'h000F_FFFF};
  bit [31:0] value;
  start_disk();
  wait_out_of_reset();
  expect_reset_values("registers, reset");
  foreach (rw[i]) begin
    reg_write(rw[i], 32'hFFFF_FFFF);
    expect_reg(rw[i], mask[i], "registers, ones");
    reg_write(rw[i], 32'h0, 4'h2);
    expect_reg(rw[i], mask[i] & 32'hFFFF_00FF, "registers, byte 1 cleared");
    reg_write(rw[i], 32'hA5A5_A5A5, 4'hD);
    expect_reg(rw[i], mask[i] & 32'hA5A5_00A5, "registers, bytes 0, 2 and 3");
  end
  for (int z = 0; z < 16; z += 5) begin
    reg_write(zone_freq_addr(z), 32'hFFFF_FFFF);
    expect_reg(zone_freq_addr(z), 32'h00FF_FFFF, "registers, zone frequency");
    reg_write(zone_period_addr(z), 32'hFFFF_FFFF, 4'h7);
    expect_reg(zone_period_addr(z), 32'h00FF_FFFF, "registers, zone period");
  end
  reg_write(SA_CTRL, 32'h3, 4'h0);
  expect_reg(SA_CTRL, 1, "registers, CTRL on the full write");
  reg_write(SA_CTRL, 0);
  expect_reg(SA_CTRL, 0, "registers, CTRL cleared");
  reg_write(SA_ID, 0);
  expect_reg(SA_ID, SERVO_ID, "registers, ID written");
  for (int n = 0; n < 4; n++) begin
    longint at = clock_now() + 3 + rng.below(20);
    reg_read_at(at, SA_TB_LO, value);
    check(value == 32'(8 * at), $sformatf("registers: TB_LO 0x%08h in clock %0d", value, at));
    expect_reg(SA_TB_HI, 0, "registers, TB_HI");
  end
endtask

// RANDOM MIX
// Zones 0 and 1 hold 8 samples per cell and zone 2 holds 10.
task automatic random_zone_change(bit retune);
  if (zone == 2) change_zone(0, 8.0);
  else if (retune) change_zone(2, 10.0);
  else change_zone(1 - zone, 8.0);
endtask

// A train with random damage to the wedges and random requests and register
// writes between and inside them. The twin decides every outcome, and the
// test checks what holds whatever the outcome.
task automatic test_random_mix();
  int wedges = 30;
  longint enabled;
  longint fall;
  longint sam;
  tcr_servo_result got[int];
  int skip[int];
  ppm = rng.uniform(-1000.0, 1000.0);
  snr_db = rng.uniform(20.0, 30.0);
  open_session();
  write_zone(1, spc);
  write_zone(2, 10.0);
  enable(enabled);
  place_disk(700);
  wedge_base = rng.below(wedge_count);
  for (int i = 0; i < wedges; i++) begin
    int roll = rng.below(100);
    int flags = roll < 8 ? WF_SAM_ERRORS : roll < 12 ? WF_NO_SAM : roll < 16 ? WF_PARITY :
        roll < 19 ? WF_NO_BURSTS : 0;
    plan(i, flags, rng.range(2, 8), roll >= 19 && roll < 22 ? rng.below(wedge_count) : -1);
  end
  for (int k = 0; k < wedges - 3; k++) begin
    int roll = rng.below(100);
    wait_twin_fall(fall);
    wait_clock(fall + rng.range(5, 400));
    if (roll < 15) write_gate_lead(rng.range(1700, 2600));
    else if (roll < 25) reg_write(SA_CTRL, 3);
    else if (roll < 35) random_zone_change(1'b0);
    else if (roll < 40) random_zone_change(1'b1);
    else if (roll < 50) begin
      sam_tol = rng.range(48, 128);
      reg_write(SA_WINDOW, window_word());
    end else if (roll < 60) begin
      bit [31:0] value;
      for (int w = 0; w < RESULT_WORDS; w++) reg_read(int'(SA_RESULT0) + 4 * w, value);
      for (int a = SA_CNT_WEDGES; a <= SA_CNT_LOST; a += 4) reg_read(a, value);
      reg_read(SA_EVENTS, value);
      reg_write(SA_EVENTS, value);
    end else if (roll < 70) begin
      wait_twin_event(F_EVT_SAM_FOUND, clock_now(), sam);
      wait_clock(sam + rng.range(1, 100));
      if (rng.below(2) == 0) reg_write(SA_CTRL, 3);
      else random_zone_change(1'b0);
    end
  end
  wait_results(wedges - 4);
  results_by_index(got);
  foreach (got[i])
    if (got[i].f[F_FOUND] == 1 && got[i].f[F_PARITY_ERR] == 0) check_found(got[i], i, "random");
  for (int k = 0; k < sb.dut_hist.results.size(); k++) skip[k] = 1;
  check_gate_edges("random", skip);
endtask

// REQUESTS THAT MEET
// One run finds the clock s of the first evt_sam_found in SEARCH. Later runs
// repeat the same samples and place a request against s.
task automatic meeting_run(int variant, int delay, longint target, output longint sam_clock,
                           output longint rise_clock);
  longint enabled;
  longint request = -1;
  if (variant > 0) restart_disk();
  configure();
  write_zone(1, spc);
  rng = new(seed * 7 + 3);
  place_disk(1200);
  wedge_base = 5;
  plan(0);
  plan(1);
  cycles(delay);
  enable(enabled);
  rise_clock = enabled + RESTART_LOW + 1;
  case (variant)
    1: begin
      wait_clock(target);
      request = clock_now();
      change_zone(1 - zone, spc);
    end
    2: begin
      wait_clock(target - 3);
      reg_write_at(target - 1, SA_CTRL, 3);
    end
    4: begin
      request = rise_clock + 64 * search_limit - 1;
      wait_clock(request);
      change_zone(1 - zone, spc);
    end
    default: ;
  endcase
  if (variant != 4) begin
    wait_results(1);
    cycles(20);
  end else cycles(40);
  sam_clock = variant == 2 ? target : sb.twin_hist.last_event(F_EVT_SAM_FOUND);
endtask

task automatic test_meetings();
  longint reference;
  longint sam;
  longint rise;
  longint found;
  tcr_servo_result r;
  int limit;
  int delay;
  search_limit = 0;
  start_disk();
  wait_out_of_reset();

  // reference run
  meeting_run(0, 0, -1, sam, rise);
  check(sam > rise, "meetings: no SAM in the reference run");

  // zone change in the clock of evt_sam_found: a TRACK wedge that finishes
  reference = sam;
  meeting_run(1, 0, reference, sam, rise);
  found = sb.dut_hist.events[0].size() > 0 ? sb.dut_hist.events[0][0] : -1;
  sam = reference;
  check(found == sam, $sformatf("meetings: evt_sam_found in clock %0d, reference %0d", found, sam));
  check(sb.dut_hist.events_between(F_EVT_ZONE_CHANGE, sam + 1, sam + 1) == 1,
        "meetings: no evt_zone_change after a change in the evt_sam_found clock");
  r = sb.dut_hist.results.size() > 0 ? sb.dut_hist.results[0] : null;
  if (r != null) begin
    check(r.f[F_FOUND] == 1 && r.f[F_ZONE_CHANGE] == 1 && r.f[F_MODE] == MODE_SEARCH_V,
          $sformatf("meetings: wedge with a zone change at its SAM found %0d zone_change %0d mode %0d",
                    r.f[F_FOUND], r.f[F_ZONE_CHANGE], r.f[F_MODE]));
    check_finish_then_search(sam, r, "meetings, zone change at the SAM");
  end

  // CTRL.search one clock before evt_sam_found drops the SAM
  meeting_run(2, 0, reference, sam, rise);
  check(sb.dut_hist.events_between(F_EVT_SAM_FOUND, sam - 1, sam + 1) == 0,
        "meetings: evt_sam_found after a restart in the clock before it");
  check_gate_low(sam - 1, sam + RESTART_LOW - 1, sam + RESTART_LOW, "meetings, restart before the SAM");
  if (sb.dut_hist.results.size() > 0)
    check(index_of(sb.dut_hist.results[0]) == 1,
          "meetings: result for the wedge whose SAM the restart dropped");

  // timeout in the clock of evt_sam_found: the SAM wins
  limit = int'((reference + 1 - rise) / 64);
  delay = int'(reference + 1 - 64 * limit - rise);
  search_limit = limit;
  meeting_run(3, delay, -1, sam, rise);
  check(rise + 64 * limit - 1 == sam, $sformatf("meetings: timeout clock %0d not placed on the SAM in clock %0d",
                                                rise + 64 * limit - 1, sam));
  check_no_event(F_EVT_SEARCH_TIMEOUT, "meetings, timeout meets the SAM");
  check(sb.dut_hist.results.size() > 0 && sb.dut_hist.results[0].f[F_FOUND] == 1,
        "meetings: wedge not found when the timeout met its SAM");

  // timeout and a zone change in one clock: one restart, two events
  search_limit = 1;
  meeting_run(4, 0, -1, sam, rise);
  begin
    longint request = rise + 64 * search_limit - 1;
    check(sb.dut_hist.events_between(F_EVT_SEARCH_TIMEOUT, request + 1, request + 1) == 1 &&
          sb.dut_hist.events_between(F_EVT_ZONE_CHANGE, request + 1, request + 1) == 1,
          "meetings: timeout and zone change in one clock without both events");
    check_gate_low(request, request + RESTART_LOW, request + RESTART_LOW + 1,
                   "meetings, timeout and zone change");
  end
endtask

task automatic run_test();
  case (test_name)
    "track_train": test_track_train();
    "search_data": test_search_data();
    "sam_window": test_sam_window();
    "coast_ppm": test_coast_ppm();
    "lost_reacquire": test_lost_reacquire();
    "zone_search": test_zone_search();
    "zone_track": test_zone_track();
    "enable_clear": test_enable_clear();
    "ctrl_search": test_ctrl_search();
    "reg_writes": test_reg_writes();
    "late_gate": test_late_gate();
    "parity_wedge": test_parity_wedge();
    "sam_errors": test_sam_errors();
    "enable_search": test_enable_search();
    "enable_gray": test_enable_gray();
    "low_rate": test_low_rate();
    "late_coast": test_late_coast();
    "qual_long": test_qual_long();
    "zero_den": test_zero_den();
    "pes_sweep": test_pes_sweep();
    "servo_pes": test_servo_pes();
    "reset_wedge": test_reset_wedge();
    "first_access": test_first_access();
    "counters": test_counters();
    "apb_errors": test_apb_errors();
    "registers": test_registers();
    "meetings": test_meetings();
    "random_mix": test_random_mix();
    "sv1": test_sv1();
    "sv2": test_sv2();
    "sv3": test_sv3();
    "sv4": test_sv4();
    "sv5": test_sv5();
    default: $fatal(1, "unknown test %s", test_name);
  endcase
endtask
