// APB4 registers of the retry decoder: control, trial table, events and counters.
module tcr_retry_regs
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    // units
           tcr_retry_cfg_if.regs                        cfg,
           tcr_retry_evt_if.regs                        evt,
    // APB4
    input  logic                 [RETRY_APB_ADDR_W-1:0] paddr,
    input  logic                                        psel,
    input  logic                                        penable,
    input  logic                                        pwrite,
    input  logic                 [      APB_DATA_W-1:0] pwdata,
    input  logic                 [                 3:0] pstrb,
    input  logic                 [                 2:0] pprot,
    output logic                 [      APB_DATA_W-1:0] prdata,
    output logic                                        pready,
    output logic                                        pslverr
);

  localparam int unsigned COUNTERS = 6;
  localparam int unsigned COUNTER_SEL_W = $clog2(COUNTERS);
  localparam int unsigned TRIAL_IDX_W = $clog2(TABLE_ENTRIES);
  localparam int unsigned STICKY_W = 2;

  // counter order, one word apart from CNT_CAPTURED
  localparam int unsigned C_CAPTURED = 0;
  localparam int unsigned C_DELIVERED = 1;
  localparam int unsigned C_FAILED = 2;
  localparam int unsigned C_RECOVERED = 3;
  localparam int unsigned C_DROPPED = 4;
  localparam int unsigned C_TRIALS = 5;

  // ACCESS DECODE
  logic                     access;
  logic                     aligned;
  logic                     hit_id;
  logic                     hit_ctrl;
  logic                     hit_status;
  logic                     hit_sticky;
  logic                     hit_cfg;
  logic                     hit_count;
  logic                     hit_trial;
  logic                     hit_counter;
  logic [  TRIAL_IDX_W-1:0] trial_sel;
  logic [COUNTER_SEL_W-1:0] counter_sel;
  logic                     defined;
  logic                     write;

  assign access = rst_n && psel && penable;
  assign aligned = paddr[1:0] == 2'b00;
  assign hit_id = paddr == RA_ID;
  assign hit_ctrl = paddr == RA_CTRL;
  assign hit_status = paddr == RA_STATUS;
  assign hit_sticky = paddr == RA_EVT_STICKY;
  assign hit_cfg = paddr == RA_RETRY_CFG;
  assign hit_count = paddr == RA_TRIAL_COUNT;
  assign hit_trial = aligned && paddr[RETRY_APB_ADDR_W-1:5] == RA_TRIAL[RETRY_APB_ADDR_W-1:5];
  assign trial_sel = paddr[TRIAL_IDX_W+1:2];
  assign hit_counter = aligned && paddr >= RA_CNT_CAPTURED && paddr <= RA_CNT_TRIALS;
  assign counter_sel = paddr[COUNTER_SEL_W+1:2];
  assign defined = hit_id || hit_ctrl || hit_status || hit_sticky || hit_cfg || hit_count
      || hit_trial || hit_counter;
  assign write = access && pwrite && defined;

  assign pready = access;
  assign pslverr = access && !defined;

  // CONTROL AND TRIAL TABLE
  logic                                    enable;
  logic [     MARGIN_W-1:0]                margin;
  logic [     WINDOW_W-1:0]                window;
  logic [TABLE_COUNT_W-1:0]                count;
  logic [TABLE_ENTRIES-1:0][TRIAL_K_W-1:0] trial_k;
  logic [TABLE_ENTRIES-1:0]                trial_suspect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable        <= 1'b1;
      margin        <= MARGIN_DEFAULT;
      window        <= WINDOW_DEFAULT;
      count         <= COUNT_DEFAULT;
      trial_k       <= K_DEFAULT;
      trial_suspect <= SUSPECT_DEFAULT;
    end else if (write) begin
      if (hit_ctrl && pstrb[0]) begin
        enable <= pwdata[0];
      end
      if (hit_cfg && pstrb[0]) begin
        margin <= pwdata[MARGIN_W-1:0];
      end
      if (hit_cfg && pstrb[1]) begin
        window <= pwdata[CFG_WINDOW_LSB+:WINDOW_W];
      end
      if (hit_count && pstrb[0]) begin
        count <= pwdata[TABLE_COUNT_W-1:0];
      end
      if (hit_trial && pstrb[0]) begin
        trial_k[trial_sel] <= pwdata[TRIAL_K_W-1:0];
      end
      if (hit_trial && pstrb[1]) begin
        trial_suspect[trial_sel] <= pwdata[TRIAL_SUSPECT_BIT];
      end
    end
  end

  assign cfg.cfg.enable = enable;
  assign cfg.cfg.margin = margin;
  assign cfg.cfg.window = window;
  assign cfg.cfg.count = count;
  assign cfg.cfg.k = trial_k;
  assign cfg.cfg.suspect = trial_suspect;

  // EVENT STICKY BITS
  // An event in the cycle of a clearing write leaves its bit set.
  logic [STICKY_W-1:0] sticky;
  logic [STICKY_W-1:0] sticky_set;
  logic [STICKY_W-1:0] sticky_clear;

  assign sticky_set   = {evt.protocol, evt.overrun};
  assign sticky_clear = (write && hit_sticky) ? pwdata[STICKY_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky <= '0;
    end else begin
      sticky <= (sticky & ~sticky_clear) | sticky_set;
    end
  end

  // COUNTERS
  // A clearing write in the cycle of an update leaves the update's amount.
  logic [COUNTERS-1:0][APB_DATA_W-1:0] counter;
  logic [COUNTERS-1:0][APB_DATA_W-1:0] amount;
  logic [COUNTERS-1:0]                 bump;
  logic [COUNTERS-1:0]                 clear;

  always_comb begin
    amount = '0;
    for (int c = 0; c < COUNTERS; c++) begin
      amount[c][0] = 1'b1;
    end
    amount[C_TRIALS] = APB_DATA_W'(evt.delivered_status.trials);
  end

  assign bump[C_CAPTURED] = evt.captured;
  assign bump[C_DELIVERED] = evt.delivered;
  assign bump[C_FAILED] = evt.delivered && evt.delivered_status.fail;
  assign bump[C_RECOVERED] = evt.delivered && !evt.delivered_status.fail
      && evt.delivered_status.recovered;
  assign bump[C_DROPPED] = evt.overrun;
  assign bump[C_TRIALS] = evt.delivered;

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    logic [APB_DATA_W:0] sum;

    assign sum = {1'b0, counter[c]} + {1'b0, amount[c]};
    assign clear[c] = write && hit_counter && counter_sel == COUNTER_SEL_W'(c);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        counter[c] <= '0;
      end else if (bump[c]) begin
        if (clear[c]) begin
          counter[c] <= amount[c];
        end else begin
          counter[c] <= sum[APB_DATA_W] ? '1 : sum[APB_DATA_W-1:0];
        end
      end else if (clear[c]) begin
        counter[c] <= '0;
      end
    end
  end

  // READ DATA
  always_comb begin
    prdata = '0;
    if (access && !pwrite) begin
      if (hit_id) begin
        prdata = RETRY_ID;
      end
      if (hit_ctrl) begin
        prdata[0] = enable;
      end
      if (hit_status) begin
        prdata[SLOTS-1:0] = evt.slot_busy;
        prdata[SLOTS] = evt.decode_busy;
      end
      if (hit_sticky) begin
        prdata[STICKY_W-1:0] = sticky;
      end
      if (hit_cfg) begin
        prdata[MARGIN_W-1:0] = margin;
        prdata[CFG_WINDOW_LSB+:WINDOW_W] = window;
      end
      if (hit_count) begin
        prdata[TABLE_COUNT_W-1:0] = count;
      end
      if (hit_trial) begin
        prdata[TRIAL_K_W-1:0] = trial_k[trial_sel];
        prdata[TRIAL_SUSPECT_BIT] = trial_suspect[trial_sel];
      end
      for (int c = 0; c < COUNTERS; c++) begin
        if (hit_counter && counter_sel == COUNTER_SEL_W'(c)) begin
          prdata = counter[c];
        end
      end
    end
  end

endmodule
