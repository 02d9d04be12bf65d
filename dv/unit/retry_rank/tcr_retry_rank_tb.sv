// Unit testbench of the rank lists against a plain sort.
module tcr_retry_rank_tb;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  localparam int unsigned LISTS = SLOTS * INTERLEAVES;

  // DUT
  logic clk = 1'b0;
  logic rst_n;

  tcr_retry_rank_if rank_bus ();

  tcr_retry_rank dut (
      .clk  (clk),
      .rst_n(rst_n),
      .rank (rank_bus.rank)
  );

  always #5 clk = ~clk;

  // REFERENCE
  // Each list keeps the lowest RANK_LEN symbols seen since its clear. A symbol
  // beyond them never comes back, so the reference sorts at most RANK_LEN + 1.
  typedef struct {
    int unsigned key;
    int unsigned index;
  } entry_t;

  typedef struct {
    bit          valid;
    int unsigned slot;
    int unsigned interleave;
    int unsigned index;
    int unsigned key;
    bit          clear;
    int unsigned clear_slot;
  } input_t;

  entry_t      ref_list     [       LISTS] [$];
  int unsigned next_index   [       LISTS];
  input_t      pipe         [RANK_LATENCY];
  int          errors = 0;
  int          passed = 0;
  int          failed = 0;
  longint      compared = 0;
  longint      symbols = 0;

  function automatic bit ranks_ahead(entry_t a, entry_t b);
    return a.key < b.key || (a.key == b.key && a.index < b.index);
  endfunction

  function automatic void ref_insert(int unsigned list, int unsigned key, int unsigned index);
    entry_t all[$];
    entry_t e;
    all = ref_list[list];
    e.key = key;
    e.index = index;
    all.push_back(e);
    for (int i = 0; i < all.size(); i++) begin
      for (int j = 0; j + 1 < all.size() - i; j++) begin
        if (ranks_ahead(all[j+1], all[j])) begin
          e = all[j];
          all[j] = all[j+1];
          all[j+1] = e;
        end
      end
    end
    while (all.size() > RANK_LEN) void'(all.pop_back());
    ref_list[list] = all;
  endfunction

  function automatic void ref_apply(input_t in);
    if (in.clear) begin
      for (int u = 0; u < INTERLEAVES; u++) ref_list[in.clear_slot*INTERLEAVES+u].delete();
    end
    if (in.valid) ref_insert(in.slot * INTERLEAVES + in.interleave, in.key, in.index);
  endfunction

  function automatic void ref_reset();
    for (int l = 0; l < LISTS; l++) begin
      ref_list[l].delete();
      next_index[l] = 0;
    end
    for (int p = 0; p < RANK_LATENCY; p++) pipe[p] = '{default: 0};
  endfunction

  // COMPARISON
  function automatic void compare_lists();
    for (int l = 0; l < LISTS; l++) begin
      int s = l / INTERLEAVES;
      int u = l % INTERLEAVES;
      for (int i = 0; i < ref_list[l].size(); i++) begin
        if (int'(rank_bus.list[s][u][i]) != ref_list[l][i].index) begin
          if (errors < 10) begin
            $display("slot %0d interleave %0d entry %0d: index %0d, expected %0d (key %0d)", s, u,
                     i, rank_bus.list[s][u][i], ref_list[l][i].index, ref_list[l][i].key);
          end
          errors++;
        end
      end
      compared++;
    end
  endfunction

  // DRIVER
  // Inputs change at the falling edge. A symbol driven there is in the lists
  // RANK_LATENCY rising edges later, when the reference takes it.
  task automatic step(input_t in);
    ref_apply(pipe[RANK_LATENCY-1]);
    compare_lists();
    for (int p = RANK_LATENCY - 1; p > 0; p--) pipe[p] = pipe[p-1];
    pipe[0] = in;
    rank_bus.valid = in.valid;
    rank_bus.slot = SLOT_IDX_W'(in.slot);
    rank_bus.interleave = INTERLEAVE_W'(in.interleave);
    rank_bus.index = RS_POS_W'(in.index);
    rank_bus.key = RANK_KEY_W'(in.key);
    rank_bus.clear = in.clear;
    rank_bus.clear_slot = SLOT_IDX_W'(in.clear_slot);
    if (in.valid) symbols++;
    @(negedge clk);
  endtask

  task automatic idle(int cycles);
    input_t none = '{default: 0};
    repeat (cycles) step(none);
  endtask

  task automatic do_reset();
    input_t none = '{default: 0};
    rst_n = 1'b0;
    step(none);
    step(none);
    rst_n = 1'b1;
    ref_reset();
  endtask

  task automatic check(string name);
    if (errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d mismatches)", name, errors);
    end
    errors = 0;
  endtask

  // KEYS
  typedef enum int {
    KEYS_UNIFORM,
    KEYS_FEW,
    KEYS_EQUAL,
    KEYS_FALLING,
    KEYS_CHANNEL
  } keys_e;

  function automatic int unsigned pick_key(keys_e mode, int unsigned position);
    case (mode)
      KEYS_UNIFORM: return $urandom_range(0, 2 ** RANK_KEY_W - 1);
      KEYS_FEW: return $urandom_range(0, 3) * 5;
      KEYS_EQUAL: return 17;
      KEYS_FALLING: return (2 ** RANK_KEY_W - 1) - (position % 2 ** RANK_KEY_W);
      default: begin
        // mostly reliable symbols, a few candidates
        if ($urandom_range(0, 99) < 3) return $urandom_range(0, 2 ** REL_W - 1);
        return 2 ** REL_W + ($urandom_range(
            0, 99
        ) < 80 ? 2 ** REL_W - 1 : $urandom_range(
            0, 2 ** REL_W - 1
        ));
      end
    endcase
  endfunction

  task automatic clear_all();
    input_t in = '{default: 0};
    for (int s = 0; s < SLOTS; s++) begin
      in.clear = 1'b1;
      in.clear_slot = s;
      step(in);
    end
    for (int l = 0; l < LISTS; l++) next_index[l] = 0;
  endtask

  // A whole sector in disk order, with its clear at symbol 0.
  task automatic send_sector(int unsigned slot, keys_e mode, int gap_pct);
    input_t in = '{default: 0};
    for (int p = 0; p < SECTOR_SYMS; p++) begin
      while ($urandom_range(0, 99) < gap_pct) idle(1);
      in.valid = 1'b1;
      in.slot = slot;
      in.interleave = p % INTERLEAVES;
      in.index = p / INTERLEAVES;
      in.key = pick_key(mode, p);
      in.clear = p == 0;
      in.clear_slot = slot;
      step(in);
    end
  endtask

  // TESTS
  task automatic test_sectors();
    keys_e modes[5] = '{KEYS_CHANNEL, KEYS_UNIFORM, KEYS_FEW, KEYS_EQUAL, KEYS_FALLING};
    foreach (modes[m]) begin
      send_sector(m % SLOTS, modes[m], m == 0 ? 0 : 20);
      idle(RANK_LATENCY + 1);
    end
    check("sectors");
  endtask

  // Both slots fill at once, symbols of any list in any cycle, random clears.
  task automatic test_two_slots(int cycles, keys_e mode, int clear_pct);
    clear_all();
    for (int c = 0; c < cycles; c++) begin
      input_t in = '{default: 0};
      int unsigned list;
      in.valid = $urandom_range(0, 99) < 85;
      in.slot = $urandom_range(0, SLOTS - 1);
      in.interleave = $urandom_range(0, INTERLEAVES - 1);
      in.key = pick_key(mode, c);
      in.clear = $urandom_range(0, 999) < clear_pct;
      in.clear_slot = $urandom_range(0, SLOTS - 1);
      list = in.slot * INTERLEAVES + in.interleave;
      if (in.clear) begin
        for (int u = 0; u < INTERLEAVES; u++) next_index[in.clear_slot*INTERLEAVES+u] = 0;
      end
      if (next_index[list] >= RS_N) begin
        in.clear = 1'b1;
        in.clear_slot = in.slot;
        for (int u = 0; u < INTERLEAVES; u++) next_index[in.slot*INTERLEAVES+u] = 0;
      end
      in.index = next_index[list] + ($urandom_range(0, 3) == 0 ? 1 : 0);
      if (in.index >= RS_N) in.index = RS_N - 1;
      if (in.valid) next_index[list] = in.index + 1;
      step(in);
    end
    idle(RANK_LATENCY + 1);
  endtask

  // One list every cycle, the clear of its own slot along with a symbol.
  task automatic test_one_list();
    input_t in = '{default: 0};
    for (int r = 0; r < 6; r++) begin
      for (int j = 0; j < RS_N; j++) begin
        in.valid = 1'b1;
        in.slot = r % SLOTS;
        in.interleave = r % INTERLEAVES;
        in.index = j;
        in.key = pick_key(r % 2 == 1 ? KEYS_FEW : KEYS_UNIFORM, j);
        in.clear = j == 0;
        in.clear_slot = in.slot;
        step(in);
      end
    end
    idle(RANK_LATENCY + 1);
    check("one_list_every_cycle");
  endtask

  // A clear of one slot while the other keeps filling.
  task automatic test_clear_other();
    input_t in = '{default: 0};
    clear_all();
    for (int j = 0; j < 200; j++) begin
      for (int s = 0; s < SLOTS; s++) begin
        in.valid = 1'b1;
        in.slot = s;
        in.interleave = j % INTERLEAVES;
        in.index = j / INTERLEAVES;
        in.key = pick_key(KEYS_FEW, j);
        in.clear = j % 64 == 0 && s == 0;
        in.clear_slot = 1;
        step(in);
      end
    end
    idle(RANK_LATENCY + 1);
    check("clear_other_slot");
  endtask

  task automatic test_reset();
    send_sector(0, KEYS_FEW, 0);
    do_reset();
    test_two_slots(500, KEYS_FEW, 0);
    check("reset_then_fill");
  endtask

  // MAIN
  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rank_bus.valid = 1'b0;
    rank_bus.slot = '0;
    rank_bus.interleave = '0;
    rank_bus.index = '0;
    rank_bus.key = '0;
    rank_bus.clear = 1'b0;
    rank_bus.clear_slot = '0;
    @(negedge clk);
    do_reset();

    test_sectors();
    test_two_slots(20_000, KEYS_FEW, 2);
    check("two_slots_few_keys");
    test_two_slots(20_000, KEYS_UNIFORM, 1);
    check("two_slots_uniform_keys");
    test_two_slots(10_000, KEYS_EQUAL, 3);
    check("two_slots_equal_keys");
    test_two_slots(10_000, KEYS_CHANNEL, 1);
    check("two_slots_channel_keys");
    test_one_list();
    test_clear_other();
    test_reset();

    $display("retry_rank: %0d symbols, %0d list comparisons", symbols, compared);
    $display("retry_rank: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "retry_rank unit test failed");
    $finish;
  end

endmodule
