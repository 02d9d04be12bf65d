// Formal harness of the register unit under an APB4 master, with the zone RAMs cut.
module tcr_regs_fv
  import tcr_pkg::*;
#(
    parameter int unsigned WAIT_MAX = 112,  // access cycles before pready, at most
    parameter int unsigned SNAP_GAP = 128   // cycles between snapshot requests, at least
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [      ZONE_W-1:0] zone_sel,
    input logic [  APB_ADDR_W-1:0] paddr,
    input logic                    psel,
    input logic                    penable,
    input logic                    pwrite,
    input logic [  APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic                    snap_req,
    input logic                    snap_active,
    input logic [             5:0] events,
    input logic [   BIT_IDX_W-1:0] sync_pos,
    input logic [             2:0] sync_state,
    input logic [ STS_COUNT_W-1:0] corrected,
    input logic [ STS_COUNT_W-1:0] erasures
);

  localparam int unsigned GAP_W = $clog2(SNAP_GAP + 1);
  localparam int unsigned WAIT_W = $clog2(WAIT_MAX + 2);
  localparam int unsigned STEP_W = $clog2(ZONE_WORDS) + 1;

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

  // APB4 MASTER
  // A setup cycle is followed by access cycles until pready, with the
  // address, direction, data and strobes held throughout. An access under
  // way in a reset cycle may go on after it, as a master that is not reset
  // with the block keeps it until pready, or be dropped.
  logic                    setup_q;
  logic                    wait_q;
  logic                    reset_held_q;
  logic [  APB_ADDR_W-1:0] paddr_q;
  logic                    pwrite_q;
  logic [  APB_DATA_W-1:0] pwdata_q;
  logic [APB_DATA_W/8-1:0] pstrb_q;
  logic                    pready;
  logic                    pslverr;
  logic [  APB_DATA_W-1:0] prdata;

  always_ff @(posedge clk) begin
    paddr_q  <= paddr;
    pwrite_q <= pwrite;
    pwdata_q <= pwdata;
    pstrb_q  <= pstrb;
    if (!rst_n) begin
      setup_q <= 1'b0;
      wait_q  <= 1'b0;
    end else begin
      setup_q <= psel & ~penable;
      wait_q  <= psel & penable & ~pready;
    end
    reset_held_q <= !rst_n && psel;
  end

  always_comb begin
    if (penable) begin
      assume (psel && (setup_q || wait_q || reset_held_q));
    end
    if (setup_q || wait_q) begin
      assume (psel && penable);
    end
    if (setup_q || wait_q || (reset_held_q && penable)) begin
      assume (paddr == paddr_q && pwrite == pwrite_q && pwdata == pwdata_q && pstrb == pstrb_q);
    end
  end

  // SECTOR STARTS
  // Snapshot requests come at sector starts, far more than SNAP_GAP apart.
  logic [GAP_W-1:0] since_snap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_snap_q <= GAP_W'(SNAP_GAP);
    end else if (snap_req) begin
      since_snap_q <= '0;
    end else if (since_snap_q != GAP_W'(SNAP_GAP)) begin
      since_snap_q <= since_snap_q + 1'b1;
    end
  end

  always_comb begin
    if (snap_req) begin
      assume (since_snap_q == GAP_W'(SNAP_GAP));
    end
  end

  // DESIGN
  tcr_snap_if snap ();
  tcr_cfg_if cfg ();
  tcr_evt_if evt ();
  tcr_adapt_if adapt ();

  assign snap.req         = snap_req;
  assign snap.active      = snap_active;
  assign evt.sync_found   = events[0];
  assign evt.sync_timeout = events[1];
  assign evt.sector_end   = events[2];
  assign evt.abort        = events[3];
  assign evt.overrun      = events[4];
  assign evt.delivered    = events[5];
  assign evt.failed       = events[5] & events[0];
  assign evt.corrected    = corrected;
  assign evt.erasures     = erasures;
  assign evt.sync_pos     = sync_pos;
  assign evt.sync_state   = sync_state_e'(sync_state);
  assign adapt.freq       = '0;
  assign adapt.tap        = '0;
  assign adapt.gain       = '0;
  assign adapt.dc         = '0;

  tcr_regs dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .zone_sel(zone_sel),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (3'b000),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .snap    (snap),
      .cfg     (cfg),
      .evt     (evt),
      .adapt   (adapt)
  );

  // SHADOW WRITES TO A PENDING ZONE
  // Zone z's shadow words lie at 0x1000 + 0x80z.
  logic              access;
  logic              shadow_write;
  logic [ZONE_W-1:0] zone;

  assign access       = psel & penable;
  assign zone         = paddr[10:7];
  assign shadow_write = access && pwrite && paddr[13:11] == 3'b010 && paddr[1:0] == 2'b00;

`ifdef FV_REFUSE
  always_comb begin
    if (rst_n && shadow_write && dut.init_done) begin
      if (dut.pending[zone]) begin
        assert (!dut.zone_req && dut.commit_set == '0);
        assert (!pready || pslverr);
      end else begin
        assert (!pslverr);
      end
    end
  end
`endif

`ifdef FV_WAIT
  // ACCESS TIME
  // work is an upper bound on the cycles still needed by the zone table
  // before the access completes: the rest of the post-reset clear, the
  // operation running, a copy of 6 cycles per pending zone, a waiting
  // snapshot, one more snapshot request (7 cycles with the request cycle)
  // and the access itself. A snapshot's own copy is counted with the pending
  // zones unless that zone is being copied already.
  localparam int unsigned WORK_W = 8;
  localparam int unsigned COPY_CYCLES = ZONE_WORDS + 2;

  // op_e values of the zone table, which a hierarchical name cannot reach
  localparam logic [2:0] OP_COPY = 3'd2;

  typedef logic [WORK_W-1:0] work_t;

  logic  [WAIT_W-1:0] waited_q;
  logic               credit_q;
  logic               credit;  // a snapshot request can still come in this access
  logic               zone_access;
  logic  [ ZONES-1:0] uncopied;
  work_t              copies;
  work_t              work;

  assign zone_access = dut.u_apb.window_hit && !dut.u_apb.refused;
  assign uncopied    = dut.u_zone.pending_q
      & ~((dut.u_zone.op_q == OP_COPY) ? ZONES'(1) << dut.u_zone.op_zone_q : '0);

  assign credit = wait_q ? credit_q : since_snap_q >= GAP_W'(SNAP_GAP - WAIT_MAX);

  always_comb begin
    copies = '0;
    for (int z = 0; z < ZONES; z++) begin
      copies = copies + work_t'(uncopied[z]);
    end
    work = '0;
    if (!dut.u_zone.init_done) begin
      work = work + work_t'(ZONE_CLEAR_CYCLES) - work_t'(dut.u_zone.clear_addr_q);
    end
    if (dut.u_zone.transfer_busy) begin
      work = work + work_t'(ZONE_WORDS + 1) - work_t'(dut.u_zone.step_q);
    end
    work = work + work_t'(COPY_CYCLES) * copies;
    if (dut.u_zone.snap_wait_q
        && !(dut.u_zone.snap_copy_q && uncopied[dut.u_zone.snap_zone_q])) begin
      work = work + work_t'(COPY_CYCLES);
    end
    if (credit) begin
      work = work + work_t'(COPY_CYCLES + 1);
    end
    if (zone_access && !dut.u_zone.apb_done_q) begin
      work = work + (dut.u_zone.apb_busy ? work_t'(2) - work_t'(dut.u_zone.step_q) : work_t'(3));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !access || pready) begin
      waited_q <= '0;
    end else if (waited_q != '1) begin
      waited_q <= waited_q + 1'b1;
    end
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else if (access && !pready) begin
      credit_q <= credit && !snap_req;
    end
  end

  always_comb begin
    if (rst_n && access) begin
      assert (waited_q < WAIT_W'(WAIT_MAX) || pready);
    end
  end

  // helpers for the induction
  always_comb begin
    if (rst_n && access && !pready) begin
      assert ((WAIT_W + 1)'(waited_q) + (WAIT_W + 1)'(work) <= (WAIT_W + 1)'(WAIT_MAX));
      assert (work != '0);
    end
    if (rst_n && wait_q && !credit_q) begin
      assert (since_snap_q < GAP_W'(waited_q) + GAP_W'(SNAP_GAP - WAIT_MAX));
    end
    if (rst_n) begin
      assert (waited_q == '0 || wait_q);
    end
    if (rst_n) begin
      assert (!dut.u_zone.transfer_busy || dut.u_zone.step_q <= STEP_W'(ZONE_WORDS));
      assert (!dut.u_zone.apb_busy || dut.u_zone.step_q <= STEP_W'(1));
      assert (dut.u_zone.op_q <= 3'd5);
      if (dut.u_zone.snap_wait_q) begin
        if (dut.u_zone.transfer_busy || dut.u_zone.apb_busy) begin
          assert (since_snap_q < GAP_W'(dut.u_zone.step_q));
        end else begin
          assert (since_snap_q <= GAP_W'(ZONE_WORDS));
        end
      end
      if (dut.u_zone.transfer_busy && dut.u_zone.op_capture_q) begin
        assert (since_snap_q <= GAP_W'(dut.u_zone.step_q) + GAP_W'(ZONE_WORDS + 1) && !dut.u_zone.snap_wait_q);
      end
      if (!dut.u_zone.init_done) begin
        assert (dut.u_zone.pending_q == '0 && !dut.u_zone.snap_wait_q && dut.zone_valid == '0);
      end
    end
    if (rst_n && wait_q) begin
      assert (!dut.u_zone.apb_busy || zone_access);
      assert (!dut.u_zone.apb_done_q || zone_access);
    end
  end
`endif

endmodule
