package tcr_retry_tb_pkg;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function int tcr_rm_sector_clean(input int seed);
  import "DPI-C" function int tcr_rm_sector_read(input int seed, input real snr_db);
  import "DPI-C" function void tcr_rm_sector_free(input int h);
  import "DPI-C" function int tcr_rm_get_sym(input int h, input int p);
  import "DPI-C" function void tcr_rm_set_sym(input int h, input int p, input int packed_sym);
  import "DPI-C" function int tcr_rm_written_byte(input int h, input int i);
  import "DPI-C" function int tcr_rm_written_sym(input int h, input int p);
  import "DPI-C" function int tcr_rm_channel_fail(input int h, input int cap);
  import "DPI-C" function void tcr_rm_decode(input int h, input int cap, input int margin,
                                             input int window, input int count,
                                             input longint table_k, input int table_suspect);
  import "DPI-C" function int tcr_rm_out_byte(input int h, input int i);
  import "DPI-C" function int tcr_rm_fail(input int h);
  import "DPI-C" function int tcr_rm_corrected(input int h);
  import "DPI-C" function int tcr_rm_k_total(input int h);
  import "DPI-C" function int tcr_rm_iterations(input int h);
  import "DPI-C" function int tcr_rm_trials(input int h);
  import "DPI-C" function int tcr_rm_recovered(input int h);
  import "DPI-C" function void tcr_rm_trace(input int on);

  localparam int USER_BYTES = 4096;
  localparam int BEATS = USER_BYTES / 8;
  localparam int LAST_SYM = SECTOR_SYMS - 1;
  localparam int CHANNEL_PERIOD = 5585;  // cycles per sector at full rate
  localparam int TRIAL0_CYCLES_MAX = 4 * TRIAL_CYCLES_MAX + WRITE_CYCLES_MAX + CRC_CYCLES_MAX;
  localparam int COUNTERS = 6;
  localparam int APB_WAIT_LIMIT = 16;

  typedef enum int {
    CNT_CAPTURED,
    CNT_DELIVERED,
    CNT_FAILED,
    CNT_RECOVERED,
    CNT_DROPPED,
    CNT_TRIALS
  } counter_e;

  // ERROR REPORTING
  int errors;
  int error_limit = 20;
  longint now;  // cycle being sampled

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", now, message);
    if (errors >= error_limit) $fatal(1, "%0d errors, test stopped", errors);
  endfunction

  function automatic int pack_sym(int value, int score, bit cand);
    return (int'(cand) << 14) | ((score & 'hF) << 10) | (value & 'h3FF);
  endfunction

  // RANDOM NUMBERS
  class tcr_retry_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = seed * 32'h9E37_79B9 + 32'h6D2B_79F5;
      if (state == 0) state = 1;
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int below(int n);
      return int'(next() % n);
    endfunction

    function int range(int low, int high);
      return low + below(high - low + 1);
    endfunction

    function bit chance(int percent);
      return below(100) < percent;
    endfunction
  endclass

  // CONFIGURATION OF A SECTOR
  typedef struct {
    bit enable;
    int margin;
    int window;
    int count;
    int k[TABLE_ENTRIES];
    bit suspect[TABLE_ENTRIES];
  } retry_config_t;

  function automatic int decode_bound(retry_config_t cfg);
    int entries = cfg.count > TABLE_ENTRIES ? TABLE_ENTRIES : cfg.count;
    int suspects = 0;
    int trials;
    for (int i = 0; i < entries; i++) suspects += cfg.suspect[i];
    trials = 4 + 8 * entries + 12 * suspects;
    return trials * TRIAL_CYCLES_MAX + 20 * SUSPECT_CYCLES_MAX + 3 * WRITE_CYCLES_MAX +
        2 * CRC_CYCLES_MAX;
  endfunction

  // REGISTER MODEL
  class tcr_retry_regs;
    bit enable;
    bit [31:0] retry_cfg;
    bit [31:0] trial_count;
    bit [31:0] trial[TABLE_ENTRIES];
    bit [31:0] counter[COUNTERS];
    bit [1:0] sticky;

    function new();
      reset();
    endfunction

    function void reset();
      enable = 1'b1;
      retry_cfg = 32'(MARGIN_DEFAULT) | (32'(WINDOW_DEFAULT) << CFG_WINDOW_LSB);
      trial_count = 32'(COUNT_DEFAULT);
      for (int i = 0; i < TABLE_ENTRIES; i++)
        trial[i] = 32'(K_DEFAULT[i]) | (32'(SUSPECT_DEFAULT[i]) << TRIAL_SUSPECT_BIT);
      foreach (counter[i]) counter[i] = 0;
      sticky = 0;
    endfunction

    function retry_config_t config_now();
      retry_config_t cfg;
      cfg.enable = enable;
      cfg.margin = int'(retry_cfg[MARGIN_W-1:0]);
      cfg.window = int'(retry_cfg[CFG_WINDOW_LSB+:WINDOW_W]);
      cfg.count = int'(trial_count[TABLE_COUNT_W-1:0]);
      for (int i = 0; i < TABLE_ENTRIES; i++) begin
        cfg.k[i] = int'(trial[i][TRIAL_K_W-1:0]);
        cfg.suspect[i] = trial[i][TRIAL_SUSPECT_BIT];
      end
      return cfg;
    endfunction

    static function bit is_error(bit [7:0] addr);
      if (addr[1:0] != 0) return 1'b1;
      if (addr <= RA_TRIAL_COUNT) return 1'b0;
      if (addr >= RA_TRIAL && addr <= RA_CNT_TRIALS) return 1'b0;
      return 1'b1;
    endfunction

    static function bit [31:0] rw_mask(bit [7:0] addr);
      if (addr == RA_CTRL) return 32'h1;
      if (addr == RA_RETRY_CFG) return 32'h30F;
      if (addr == RA_TRIAL_COUNT) return 32'hF;
      if (addr >= RA_TRIAL && addr < RA_CNT_CAPTURED) return 32'h13F;
      return 0;
    endfunction

    // Expected read data and the bits that are known. The decode busy bit is
    // known only while no captured sector waits for its decode.
    function void read(bit [7:0] addr, bit [1:0] slot_busy, bit decode_known, output bit [31:0] value,
                       output bit [31:0] known);
      known = 32'hFFFF_FFFF;
      value = 0;
      if (addr == RA_ID) value = RETRY_ID;
      else if (addr == RA_CTRL) value = 32'(enable);
      else if (addr == RA_STATUS) begin
        value = 32'(slot_busy);
        if (!decode_known) known[2] = 1'b0;
      end else if (addr == RA_EVT_STICKY) value = 32'(sticky);
      else if (addr == RA_RETRY_CFG) value = retry_cfg;
      else if (addr == RA_TRIAL_COUNT) value = trial_count;
      else if (addr >= RA_TRIAL && addr < RA_CNT_CAPTURED) value = trial[(addr-RA_TRIAL)/4];
      else if (addr >= RA_CNT_CAPTURED && addr <= RA_CNT_TRIALS)
        value = counter[(addr-RA_CNT_CAPTURED)/4];
    endfunction

    function void write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] bytes = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      bit [31:0] mask = rw_mask(addr) & bytes;
      if (is_error(addr)) return;
      if (addr == RA_CTRL) enable = (enable & !mask[0]) | (data[0] & mask[0]);
      else if (addr == RA_RETRY_CFG) retry_cfg = (retry_cfg & ~mask) | (data & mask);
      else if (addr == RA_TRIAL_COUNT) trial_count = (trial_count & ~mask) | (data & mask);
      else if (addr >= RA_TRIAL && addr < RA_CNT_CAPTURED)
        trial[(addr-RA_TRIAL)/4] = (trial[(addr-RA_TRIAL)/4] & ~mask) | (data & mask);
      else if (addr == RA_EVT_STICKY) sticky &= ~data[1:0];
      else if (addr >= RA_CNT_CAPTURED && addr <= RA_CNT_TRIALS)
        counter[(addr-RA_CNT_CAPTURED)/4] = 0;
    endfunction

    function void add(counter_e which, int amount);
      longint sum = longint'(counter[which]) + amount;
      counter[which] = sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(sum);
    endfunction
  endclass

  // ONE CYCLE AT THE PORTS
  typedef struct {
    longint cycle;
    bit rst_n;
    bit sym_valid;
    int sym;
    bit first;
    bit last;
    bit abort;
    int seq;
    int cap;
    int source;
    bit tvalid;
    bit tready;
    bit tlast;
    bit [63:0] tdata;
    bit sts_fail;
    int corrected;
    int k_total;
    int iterations;
    int trials;
    int sts_seq;
    bit overrun_before;
    bit evt_overrun;
    bit evt_protocol;
    bit psel;
    bit penable;
    bit pwrite;
    bit [7:0] paddr;
    bit [31:0] pwdata;
    bit [3:0] pstrb;
    bit [31:0] prdata;
    bit pready;
    bit pslverr;
  } tcr_retry_sample_t;

  // MONITOR
  // Samples the ports in the middle of every cycle and checks the AXI4-Stream
  // hold rules and the known state of the control outputs.
  class tcr_retry_monitor;
    virtual tcr_retry_tb_if vif;
    tcr_retry_sample_t previous;
    bit have_previous;

    function new(virtual tcr_retry_tb_if vif);
      this.vif = vif;
    endfunction

    function tcr_retry_sample_t sample();
      tcr_retry_sample_t s;
      s.cycle = vif.cycle;
      s.rst_n = vif.rst_n;
      s.sym_valid = vif.s_sym_valid;
      s.sym = pack_sym(int'(vif.s_sym_value), int'(vif.s_sym_score), vif.s_sym_cand);
      s.first = vif.s_sym_first;
      s.last = vif.s_sym_last;
      s.abort = vif.s_sym_abort;
      s.seq = int'(vif.s_sym_seq);
      s.cap = int'(vif.s_sym_cap);
      s.source = vif.source;
      s.tvalid = vif.m_axis_tvalid;
      s.tready = vif.m_axis_tready;
      s.tlast = vif.m_axis_tlast;
      s.tdata = vif.m_axis_tdata;
      s.sts_fail = vif.sts_fail;
      s.corrected = int'(vif.sts_corrected);
      s.k_total = int'(vif.sts_k_total);
      s.iterations = int'(vif.sts_iterations);
      s.trials = int'(vif.sts_trials);
      s.sts_seq = int'(vif.sts_seq);
      s.overrun_before = vif.sts_overrun_before;
      s.evt_overrun = vif.evt_overrun;
      s.evt_protocol = vif.evt_protocol;
      s.psel = vif.psel;
      s.penable = vif.penable;
      s.pwrite = vif.pwrite;
      s.paddr = vif.paddr;
      s.pwdata = vif.pwdata;
      s.pstrb = vif.pstrb;
      s.prdata = vif.prdata;
      s.pready = vif.pready;
      s.pslverr = vif.pslverr;
      check_known(s);
      check_hold(s);
      previous = s;
      have_previous = 1'b1;
      return s;
    endfunction

    function void check_known(tcr_retry_sample_t s);
      if (!s.rst_n) return;
      if ($isunknown({vif.m_axis_tvalid, vif.evt_overrun, vif.evt_protocol}))
        fail("tvalid or an event output unknown");
      if (vif.psel && vif.penable && $isunknown({vif.pready, vif.pslverr}))
        fail("pready or pslverr unknown in an access cycle");
      if (vif.m_axis_tvalid === 1'b1 &&
          $isunknown({vif.m_axis_tdata, vif.m_axis_tlast, vif.sts_fail, vif.sts_corrected,
                      vif.sts_k_total, vif.sts_iterations, vif.sts_trials, vif.sts_seq,
                      vif.sts_overrun_before}))
        fail("data, tlast or status unknown with tvalid");
    endfunction

    function void check_hold(tcr_retry_sample_t s);
      if (!s.rst_n) begin
        if (s.tvalid) fail("tvalid high in reset");
        return;
      end
      if (!have_previous || !previous.rst_n || !previous.tvalid || previous.tready) return;
      if (!s.tvalid) fail("tvalid dropped before the beat was accepted");
      else if (s.tdata != previous.tdata || s.tlast != previous.tlast ||
               s.sts_fail != previous.sts_fail || s.corrected != previous.corrected ||
               s.k_total != previous.k_total || s.iterations != previous.iterations ||
               s.trials != previous.trials || s.sts_seq != previous.sts_seq ||
               s.overrun_before != previous.overrun_before)
        fail("beat or status changed before the beat was accepted");
    endfunction
  endclass

  // EXPECTED SECTOR
  class tcr_retry_expect;
    int seq;
    int cap;
    int slot;
    int source;
    bit overrun_before;
    retry_config_t cfg;
    byte unsigned bytes[USER_BYTES];
    byte unsigned written[USER_BYTES];
    byte unsigned out[USER_BYTES];
    bit fail;
    bit recovered;
    int corrected;
    int k_total;
    int iterations;
    int trials;
    int channel_fail;
    longint last_cycle;
    longint first_beat_cycle;
    bit alone;  // nothing else decoding or waiting at its last symbol
    bit presented;
    int beat;
    int mismatches;

    // The model decodes the symbols as they were seen at the ports.
    function void decode(const ref int symbols[SECTOR_SYMS], input bit with_channel);
      longint table_k = 0;
      int table_suspect = 0;
      int h = tcr_rm_sector_clean(1);
      if (h < 0) $fatal(1, "no free model handle");
      for (int p = 0; p < SECTOR_SYMS; p++) tcr_rm_set_sym(h, p, symbols[p]);
      for (int i = 0; i < TABLE_ENTRIES; i++) begin
        table_k |= longint'(cfg.k[i]) << (6 * i);
        table_suspect |= int'(cfg.suspect[i]) << i;
      end
      tcr_rm_decode(h, cap, cfg.margin, cfg.window, cfg.count, table_k, table_suspect);
      for (int i = 0; i < USER_BYTES; i++) bytes[i] = 8'(tcr_rm_out_byte(h, i));
      fail = tcr_rm_fail(h) != 0;
      recovered = tcr_rm_recovered(h) != 0;
      corrected = tcr_rm_corrected(h);
      k_total = tcr_rm_k_total(h);
      iterations = tcr_rm_iterations(h);
      trials = tcr_rm_trials(h);
      channel_fail = with_channel ? tcr_rm_channel_fail(h, cap) : -1;
      tcr_rm_sector_free(h);
      if (source >= 0)
        for (int i = 0; i < USER_BYTES; i++) written[i] = 8'(tcr_rm_written_byte(source, i));
    endfunction

    // A loop, because Verilator expands an array compare into one expression.
    function bit out_is_written();
      for (int i = 0; i < USER_BYTES; i++) if (out[i] != written[i]) return 1'b0;
      return 1'b1;
    endfunction

    function int bound();
      if (trials == 4 && !fail) return DECODE_START_MAX + TRIAL0_CYCLES_MAX + 1;
      return DECODE_START_MAX + decode_bound(cfg) + 1;
    endfunction

    longint due_cycle = -1;  // first beat required in this cycle
  endclass

  // SCOREBOARD
  // Predicts capture, drops, events, slot use and registers cycle by cycle
  // from the inputs, and compares every delivered beat and status with the
  // model's decode of the sector.
  class tcr_retry_scoreboard;
    tcr_retry_regs regs;
    tcr_retry_expect pending[$];  // captured, in slot order, until tlast is accepted
    bit slot_busy[SLOTS];
    bit overrun_flag;
    bit with_channel;  // also run the channel's decode of every sector

    // capture state
    bit in_sector;
    bit has_slot;
    int slot;
    int index;
    int seq;
    int cap;
    int source;
    bit flag;
    retry_config_t cfg;
    int symbols[SECTOR_SYMS];
    longint sector_start;

    // tallies
    int captured;
    int delivered;
    int failed;
    int recovered;
    int dropped;
    int protocol_errors;
    int aborts;
    int bad_sectors;  // delivered without sts_fail and unequal to the written data
    int channel_failures;
    int latency_checked;
    int follow_checked;  // first beats checked to follow the previous tlast
    longint worst_latency;
    bit check_written = 1'b1;
    string kept_status;  // status of the last sector presented, zero after reset

    function new();
      regs = new();
      reset();
    endfunction

    function void reset();
      regs.reset();
      kept_status = status_text(0, 0, 0, 0, 0, 0, 0);
      pending.delete();
      foreach (slot_busy[i]) slot_busy[i] = 1'b0;
      overrun_flag = 1'b0;
      in_sector = 1'b0;
    endfunction

    function bit idle();
      return pending.size() == 0 && !in_sector;
    endfunction

    function bit decode_known();
      foreach (pending[i]) if (!pending[i].presented) return 1'b0;
      return 1'b1;
    endfunction

    function void step(tcr_retry_sample_t s);
      bit exp_overrun = 1'b0;
      bit exp_protocol = 1'b0;
      bit free_slot[SLOTS];
      bit [1:0] status_busy;
      bit do_write = 1'b0;
      int add_captured = 0;
      tcr_retry_expect done;

      now = s.cycle;
      if (!s.rst_n) begin
        if (s.pready) fail("pready high in reset");
        if (s.evt_overrun || s.evt_protocol) fail("event pulse in reset");
        reset();
        return;
      end
      foreach (free_slot[i]) free_slot[i] = 1'b0;

      // CAPTURE
      if (s.abort && in_sector) begin
        aborts++;
        drop_sector(free_slot);
      end
      if (s.sym_valid) begin
        if (in_sector && s.first) begin
          exp_protocol = 1'b1;
          drop_sector(free_slot);
        end
        if (!in_sector) begin
          if (s.first && regs.enable) start_sector(s, exp_overrun);
        end else begin
          index++;
          symbols[index] = s.sym;
        end
        if (in_sector) begin
          if (index == LAST_SYM && s.last) begin
            if (has_slot) begin
              complete_sector(s.cycle);
              add_captured = 1;
            end
            in_sector = 1'b0;
          end else if (s.last || index == LAST_SYM) begin
            exp_protocol = 1'b1;
            drop_sector(free_slot);
          end
        end
      end
      if (exp_protocol) protocol_errors++;
      if (s.evt_overrun != exp_overrun)
        fail($sformatf("evt_overrun %0b, expected %0b", s.evt_overrun, exp_overrun));
      if (s.evt_protocol != exp_protocol)
        fail($sformatf("evt_protocol %0b, expected %0b", s.evt_protocol, exp_protocol));

      // REGISTER ACCESS
      // Slots taken or freed in this cycle show busy in STATUS.
      status_busy = {slot_busy[1], slot_busy[0]};
      if (s.psel && s.penable) begin
        bit error = tcr_retry_regs::is_error(s.paddr);
        if (!s.pready) fail("pready low in an access cycle");
        if (s.pslverr != error)
          fail($sformatf("pslverr %0b at address 0x%02h, expected %0b", s.pslverr, s.paddr, error));
        if (!s.pwrite && !error) begin
          bit [31:0] value, known;
          regs.read(s.paddr, status_busy, decode_known(), value, known);
          if ((s.prdata & known) != (value & known))
            fail($sformatf("read 0x%08h at address 0x%02h, expected 0x%08h", s.prdata, s.paddr,
                           value));
        end
        do_write = s.pwrite;
      end
      if (!(s.psel && s.penable && !s.pwrite) && s.prdata != 0)
        fail($sformatf("prdata 0x%08h outside a read access", s.prdata));

      // OUTPUT
      if (s.tvalid) begin
        if (pending.size() == 0) fail("beat with no captured sector");
        else check_beat(s, free_slot, done);
      end else begin
        if (sampled_status(s) != kept_status)
          fail($sformatf("status %s with tvalid low, expected %s", sampled_status(s), kept_status));
        if (pending.size() != 0 && pending[0].presented)
          fail($sformatf("sector seq %0d: tvalid low after beat %0d", pending[0].seq,
                         pending[0].beat));
        if (pending.size() != 0 && pending[0].due_cycle == s.cycle)
          fail($sformatf("sector seq %0d: decode done, first beat missing in the cycle after the previous tlast",
                         pending[0].seq));
      end

      // END OF CYCLE
      if (do_write) regs.write(s.paddr, s.pwdata, s.pstrb);
      if (add_captured) regs.add(CNT_CAPTURED, 1);
      if (exp_overrun) begin
        regs.add(CNT_DROPPED, 1);
        regs.sticky[0] = 1'b1;
      end
      if (exp_protocol) regs.sticky[1] = 1'b1;
      if (done != null) begin
        regs.add(CNT_DELIVERED, 1);
        regs.add(CNT_FAILED, int'(done.fail));
        regs.add(CNT_RECOVERED, int'(done.recovered));
        regs.add(CNT_TRIALS, done.trials);
      end
      foreach (free_slot[i]) if (free_slot[i]) slot_busy[i] = 1'b0;
    endfunction

    function void start_sector(tcr_retry_sample_t s, output bit exp_overrun);
      in_sector = 1'b1;
      index = 0;
      symbols[0] = s.sym;
      seq = s.seq;
      cap = s.cap;
      source = s.source;
      cfg = regs.config_now();
      sector_start = s.cycle;
      exp_overrun = 1'b0;
      has_slot = 1'b0;
      flag = 1'b0;
      for (int i = 0; i < SLOTS; i++)
        if (!slot_busy[i]) begin
          slot = i;
          has_slot = 1'b1;
          break;
        end
      if (has_slot) begin
        slot_busy[slot] = 1'b1;
        flag = overrun_flag;
        overrun_flag = 1'b0;
      end else begin
        exp_overrun = 1'b1;
        overrun_flag = 1'b1;
        dropped++;
      end
    endfunction

    function void drop_sector(ref bit free_slot[SLOTS]);
      if (has_slot) begin
        free_slot[slot] = 1'b1;
        if (flag) overrun_flag = 1'b1;
      end
      in_sector = 1'b0;
      has_slot = 1'b0;
    endfunction

    function void complete_sector(longint cycle);
      tcr_retry_expect e = new();
      e.seq = seq;
      e.cap = cap;
      e.slot = slot;
      e.source = source;
      e.overrun_before = flag;
      e.cfg = cfg;
      e.last_cycle = cycle;
      e.alone = pending.size() == 0;
      e.decode(symbols, with_channel);
      if (e.channel_fail > 0) channel_failures++;
      pending.push_back(e);
      captured++;
      has_slot = 1'b0;
    endfunction

    function void check_beat(tcr_retry_sample_t s, ref bit free_slot[SLOTS],
                             inout tcr_retry_expect done);
      tcr_retry_expect e = pending[0];
      if (!e.presented) begin
        if (e.due_cycle >= 0 && s.cycle != e.due_cycle)
          fail($sformatf("sector seq %0d: first beat in cycle %0d, expected in cycle %0d", e.seq,
                         s.cycle, e.due_cycle));
        e.presented = 1'b1;
        e.first_beat_cycle = s.cycle;
        check_status(s, e);
        if (e.alone) begin
          longint latency = s.cycle - e.last_cycle;
          latency_checked++;
          if (latency > worst_latency) worst_latency = latency;
          if (latency > e.bound())
            fail($sformatf("sector seq %0d: first beat %0d cycles after its last symbol, bound %0d",
                           e.seq, latency, e.bound()));
        end
      end
      if (!s.tready) return;
      for (int i = 0; i < 8; i++) begin
        int at = 8 * e.beat + i;
        e.out[at] = s.tdata[8*i+:8];
        if (e.out[at] != e.bytes[at]) begin
          if (e.mismatches == 0)
            fail($sformatf("sector seq %0d: byte %0d is 0x%02h, model 0x%02h", e.seq, at, e.out[at],
                           e.bytes[at]));
          e.mismatches++;
        end
      end
      if (s.tlast != (e.beat == BEATS - 1))
        fail($sformatf("sector seq %0d: tlast %0b at beat %0d", e.seq, s.tlast, e.beat));
      e.beat++;
      if (s.tlast || e.beat == BEATS) begin
        void'(pending.pop_front());
        // The next sector's decode has surely ended when its bound from the
        // later of its last symbol and this sector's first beat has passed.
        if (pending.size() != 0) begin
          tcr_retry_expect next = pending[0];
          longint start = next.last_cycle > e.first_beat_cycle ? next.last_cycle : e.first_beat_cycle;
          if (!next.presented && s.cycle >= start + next.bound()) begin
            next.due_cycle = s.cycle + 1;
            follow_checked++;
          end
        end
        free_slot[e.slot] = 1'b1;
        delivered++;
        if (e.fail) failed++;
        if (e.recovered) recovered++;
        if (e.mismatches > 0)
          fail($sformatf("sector seq %0d: %0d bytes differ from the model", e.seq, e.mismatches));
        if (!s.sts_fail && e.source >= 0 && check_written && !e.out_is_written()) begin
          bad_sectors++;
          fail($sformatf("sector seq %0d delivered without sts_fail differs from the written data",
                         e.seq));
        end
        done = e;
      end
    endfunction

    static function string status_text(bit fail, int corrected, int k_total, int iterations,
                                       int trials, int seq, bit overrun_before);
      return $sformatf(
          "fail %0b corrected %0d k_total %0d iterations %0d trials %0d seq %0d overrun_before %0b",
          fail, corrected, k_total, iterations, trials, seq, overrun_before);
    endfunction

    static function string sampled_status(tcr_retry_sample_t s);
      return status_text(s.sts_fail, s.corrected, s.k_total, s.iterations, s.trials, s.sts_seq,
                         s.overrun_before);
    endfunction

    function void check_status(tcr_retry_sample_t s, tcr_retry_expect e);
      string want = status_text(e.fail, e.corrected, e.k_total, e.iterations, e.trials, e.seq,
                                e.overrun_before);
      if (sampled_status(s) != want)
        fail($sformatf("status: %s, expected %s", sampled_status(s), want));
      kept_status = want;
    endfunction

    function string summary();
      return $sformatf(
          "captured %0d delivered %0d failed %0d recovered %0d dropped %0d protocol %0d aborts %0d worst decode %0d cycles (%0d timed, %0d following)",
          captured, delivered, failed, recovered, dropped, protocol_errors, aborts, worst_latency,
          latency_checked, follow_checked);
    endfunction
  endclass

  // SECTOR AS PLAYED
  typedef enum int {
    PACE_CHANNEL,  // 16 symbols per EDC block of 25.6 cycles
    PACE_DENSE,  // one symbol every cycle
    PACE_SPARSE,  // random gaps of up to 12 cycles
    PACE_MIXED  // dense and sparse runs
  } pace_e;

  class tcr_retry_play;
    int source = -1;
    int seq;
    int cap = 40;
    int length = SECTOR_SYMS;  // symbols played from symbol 0
    int first_at = 0;  // symbol with s_sym_first, -1 for none
    int last_at = LAST_SYM;  // symbol with s_sym_last, -1 for none
    int abort_at = -1;  // play stops with an abort at this symbol
    bit abort_with_symbol;
    bit abort_on_first;  // abort of the sector before, with symbol 0
    pace_e pace = PACE_DENSE;
    longint start_cycle = -1;  // first symbol in this cycle, if not before
    int gap_before;  // idle cycles before the first symbol otherwise
    bit free_after = 1'b1;  // release the model handle once played

    function new(int source, int seq, int cap = 40);
      this.source = source;
      this.seq = seq;
      this.cap = cap;
    endfunction
  endclass

  // SYMBOL DRIVER
  class tcr_retry_driver;
    virtual tcr_retry_tb_if vif;
    mailbox #(tcr_retry_play) queue;
    tcr_retry_rng rng;
    bit busy;
    int played;
    int release_queue[$];

    function new(virtual tcr_retry_tb_if vif, int seed);
      this.vif = vif;
      queue = new();
      rng = new(seed ^ 32'h5A5A_0001);
    endfunction

    task idle();
      vif.s_sym_valid <= 1'b0;
      vif.s_sym_first <= 1'b0;
      vif.s_sym_last <= 1'b0;
      vif.s_sym_abort <= 1'b0;
    endtask

    task run();
      tcr_retry_play item;
      forever begin
        queue.get(item);
        busy = 1'b1;
        play(item);
        played++;
        // Handles stay alive for a few sectors, so the scoreboard can still
        // read the written data at the last symbol.
        if (item.free_after && item.source >= 0) begin
          release_queue.push_back(item.source);
          if (release_queue.size() > 4) tcr_rm_sector_free(release_queue.pop_front());
        end
        busy = queue.num() != 0;
      end
    endtask

    function bit done();
      return !busy && queue.num() == 0;
    endfunction

    function longint offset(pace_e pace, int i, longint previous);
      case (pace)
        PACE_CHANNEL: return longint'((i / 16) * 205 / 8 + i % 16);
        PACE_SPARSE: return i == 0 ? 0 : previous + 1 + rng.below(13);
        PACE_MIXED: return i == 0 ? 0 : previous + 1 + (rng.chance(80) ? 0 : rng.below(40));
        default: return longint'(i);
      endcase
    endfunction

    task play(tcr_retry_play item);
      longint base;
      longint at = 0;
      if (item.start_cycle >= 0) while (vif.cycle < item.start_cycle) @(posedge vif.clk);
      else repeat (item.gap_before) @(posedge vif.clk);
      base = vif.cycle;
      for (int i = 0; i < item.length; i++) begin
        int sym;
        at = offset(item.pace, i, at);
        while (vif.cycle < base + at) begin
          idle();
          @(posedge vif.clk);
        end
        if (i == item.abort_at && !item.abort_with_symbol) begin
          idle();
          vif.s_sym_abort <= 1'b1;
          @(posedge vif.clk);
          idle();
          return;
        end
        sym = item.source >= 0 ? tcr_rm_get_sym(item.source, i) : pack_sym(rng.below(1024), 15, 0);
        vif.s_sym_valid <= 1'b1;
        vif.s_sym_value <= SYM_W'(sym);
        vif.s_sym_score <= REL_W'(sym >> 10);
        vif.s_sym_cand <= sym[14];
        vif.s_sym_first <= i == item.first_at;
        vif.s_sym_last <= i == item.last_at;
        vif.s_sym_abort <= i == item.abort_at || (i == 0 && item.abort_on_first);
        vif.s_sym_seq <= SEQ_W'(item.seq);
        vif.s_sym_cap <= CAP_W'(item.cap);
        vif.source <= item.source;
        @(posedge vif.clk);
        if (i == item.abort_at) break;
      end
      idle();
    endtask
  endclass

  // APB MASTER
  // Tasks start right after a rising edge and drive the setup phase in that
  // cycle, so a test can place an access cycle exactly.
  class tcr_retry_apb;
    virtual tcr_retry_tb_if vif;
    tcr_retry_rng rng;

    function new(virtual tcr_retry_tb_if vif, int seed);
      this.vif = vif;
      rng = new(seed ^ 32'h5A5A_0002);
    endfunction

    task access(bit write, bit [7:0] addr, bit [31:0] data, bit [3:0] strb, output bit [31:0] rdata,
                output bit error);
      int waited = 0;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= write;
      vif.paddr <= addr;
      vif.pwdata <= write ? data : rng.next();
      vif.pstrb <= write ? strb : 4'h0;
      vif.pprot <= 3'(rng.below(8));
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      forever begin
        @(negedge vif.clk);
        if (vif.pready === 1'b1) break;
        if (++waited > APB_WAIT_LIMIT) begin
          fail($sformatf("no pready at address 0x%02h", addr));
          break;
        end
      end
      rdata = vif.prdata;
      error = vif.pslverr;
      @(posedge vif.clk);
      vif.psel <= 1'b0;
      vif.penable <= 1'b0;
    endtask

    task write(bit [7:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit error;
      access(1'b1, addr, data, strb, rdata, error);
    endtask

    task read(bit [7:0] addr, output bit [31:0] rdata);
      bit error;
      access(1'b0, addr, 0, 0, rdata, error);
    endtask
  endclass

  // AXI4-STREAM SINK
  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_BURSTS,  // long runs high and low
    READY_NEVER
  } ready_e;

  class tcr_retry_sink;
    ready_e mode = READY_ALWAYS;
    int percent = 50;
    int burst_cycles = 2000;
    tcr_retry_rng rng;
    bit burst_on = 1'b1;
    int burst_left;
    longint stall_from = -1;
    longint stall_until = -1;

    function new(int seed);
      rng = new(seed ^ 32'h5A5A_0003);
    endfunction

    function bit ready(longint cycle);
      if (cycle >= stall_from && cycle < stall_until) return 1'b0;
      case (mode)
        READY_RANDOM: return rng.chance(percent);
        READY_BURSTS: begin
          if (burst_left <= 0) begin
            burst_on = !burst_on;
            burst_left = 1 + rng.below(burst_cycles);
          end
          burst_left--;
          return burst_on;
        end
        READY_NEVER: return 1'b0;
        default: return 1'b1;
      endcase
    endfunction
  endclass

endpackage
