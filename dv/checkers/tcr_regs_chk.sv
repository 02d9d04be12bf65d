// Bound checker for the register unit and its zone table.
module tcr_regs_chk
  import tcr_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // APB4
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic                  pready,
    input logic                  pslverr,
    // snapshot
    input logic                  snap_req,
    input logic                  snap_ready,
    input logic                  snap_error,
    input logic [    ZONE_W-1:0] zone_sel,
    input logic [     ZONES-1:0] zone_valid,
    // zone table engine
    input logic                  init_done,
    input logic [     ZONES-1:0] pending,
    input logic                  copy_end,
    input logic                  snap_end,
    input logic [    ZONE_W-1:0] op_zone,
    input logic                  snap_wait,
    input logic [     ZONES-1:0] copy_eligible,
    input logic                  apb_start,
    input logic                  apb_req,
    input logic                  apb_done,
    input logic                  apb_busy,
    input logic                  transfer_busy,
    input logic                  shadow_ce,
    input logic                  shadow_we,
    input logic                  active_ce,
    input logic                  active_we
);

  logic selected_valid;
  logic waiting;  // access phase not yet completed

  default clocking cb @(posedge clk);
  endclocking

  assign selected_valid = zone_valid[zone_sel];

  // APB
  a_pready_in_clear :
  assert property (!init_done |-> !pready)
  else $error("pready high during the zone table clear");

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting <= 1'b0;
    end else begin
      waiting <= psel && penable && !pready;
    end
  end

  // An access phase uses the address decoded in the cycle before, so it must follow a setup
  // phase. An access held through a reset is legal as well, because the decode is right again
  // before the post-reset clear lets pready rise.
  a_access_after_setup :
  assert property (disable iff (!rst_n) psel && penable && !waiting |-> $past(
      psel && (!penable || !rst_n)
  ))
  else $error("APB access phase without a setup phase");

  a_access_bound :
  assert property (disable iff (!rst_n) psel && penable && !waiting |-> ##[0:APB_DONE_MAX-1] pready)
  else $error("APB access not completed within APB_DONE_MAX cycles");

  // SNAPSHOT
  // A newer request supersedes one still waiting for its snapshot.
  a_snap_in_time :
  assert property (disable iff (!rst_n) snap_req && selected_valid |-> ##[1:SNAP_LAT] (snap_ready || snap_req))
  else $error("snapshot not ready within SNAP_LAT cycles of its request");

  a_snap_ready_drops :
  assert property (disable iff (!rst_n) snap_req |=> !snap_ready)
  else $error("snapshot ready kept across a request");

  a_snap_ready_holds :
  assert property (disable iff (!rst_n) snap_ready && !snap_req |=> snap_ready)
  else $error("snapshot ready fell without a request");

  a_snap_ready_source :
  assert property (disable iff (!rst_n) !snap_ready ##1 snap_ready |-> $past(snap_end))
  else $error("snapshot ready rose without a completed transfer");

  a_zone_error :
  assert property (disable iff (!rst_n) snap_req && !selected_valid |=> snap_error && !snap_ready)
  else $error("invalid zone without a zone error");

  a_zone_error_source :
  assert property (disable iff (!rst_n) $past(
      rst_n
  ) && snap_error |-> $past(
      snap_req && !selected_valid
  ))
  else $error("zone error without an invalid request");

  // ZONE TABLE OWNERSHIP
  a_apb_exclusive :
  assert property (apb_busy |-> !transfer_busy && init_done)
  else $error("APB access to the zone table while a transfer owns it");

  a_apb_last :
  assert property (disable iff (!rst_n)
      apb_start |-> init_done && !snap_wait && !snap_req && copy_eligible == '0)
  else $error("APB access started ahead of a snapshot or a copy");

  // The register file keeps its request up until the table answers.
  a_apb_request_held :
  assert property (disable iff (!rst_n) apb_busy || apb_done |-> apb_req)
  else $error("zone table access lost its request before completion");

  a_ram_idle_in_reset :
  assert property (!rst_n |-> !shadow_ce && !active_ce)
  else $error("zone table RAM enabled in reset");

  a_no_read_before_clear :
  assert property ((shadow_ce && !shadow_we) || (active_ce && !active_we) |-> init_done)
  else $error("zone table read before the clear ended");

  for (genvar zone = 0; zone < ZONES; zone++) begin : g_zone
    a_pending_clears_after_copy :
    assert property (disable iff (!rst_n) $past(
        rst_n
    ) && $fell(
        pending[zone]
    ) |-> $past(
        copy_end && op_zone == ZONE_W'(zone)
    ))
    else $error("pending bit %0d cleared without a copy", zone);
  end

  // FORMAL PROPERTIES
  // Copies of the register proofs. A zone window access needs at most
  // FV_WAIT_MAX cycles after its first access cycle while snapshot requests
  // come FV_SNAP_GAP or more cycles apart. Read starts may come closer than
  // that, so the access time is checked only where no two requests were
  // closer within the last FV_SNAP_GAP + FV_WAIT_MAX cycles. Dotted names are
  // looked up in the bound tcr_regs.
  localparam int unsigned FV_WAIT_MAX = 112;
  localparam int unsigned FV_SNAP_GAP = 128;
  localparam int unsigned FV_QUIET = FV_SNAP_GAP + FV_WAIT_MAX;
  localparam int unsigned FV_ZONE_LSB = $clog2(ZONE_WORDS * ZONE_WORD_W / 8);
  localparam int unsigned FV_WINDOW_LSB = FV_ZONE_LSB + ZONE_W;
  localparam int unsigned FV_WINDOW_W = APB_ADDR_W - FV_WINDOW_LSB;
  localparam int unsigned FV_BYTE_W = $clog2(APB_DATA_W / 8);
  localparam logic [FV_WINDOW_W-1:0] FV_SHADOW_WINDOW = 3'b010;  // zone window, shadow bank

  logic                     fv_access;
  logic                     fv_shadow_write;
  logic        [ZONE_W-1:0] fv_zone;
  int unsigned              fv_waited_q;
  int unsigned              fv_since_snap_q;
  int unsigned              fv_quiet_q;

  assign fv_access = psel && penable;
  assign fv_zone = paddr[FV_WINDOW_LSB-1-:ZONE_W];
  assign fv_shadow_write = fv_access && pwrite && paddr[APB_ADDR_W-1-:FV_WINDOW_W] == FV_SHADOW_WINDOW
      && paddr[FV_BYTE_W-1:0] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || !fv_access || pready) begin
      fv_waited_q <= 0;
    end else begin
      fv_waited_q <= fv_waited_q + 1;
    end
    if (!rst_n) begin
      fv_since_snap_q <= FV_SNAP_GAP;
      fv_quiet_q      <= FV_QUIET;
    end else begin
      if (snap_req) begin
        fv_since_snap_q <= 0;
      end else if (fv_since_snap_q < FV_SNAP_GAP) begin
        fv_since_snap_q <= fv_since_snap_q + 1;
      end
      if (snap_req && fv_since_snap_q < FV_SNAP_GAP) begin
        fv_quiet_q <= 0;
      end else if (fv_quiet_q < FV_QUIET) begin
        fv_quiet_q <= fv_quiet_q + 1;
      end
    end
  end

  a_fv_pending_write_refused :
  assert property (disable iff (!rst_n)
      fv_shadow_write && init_done && pending[fv_zone] |->
      (!pready || pslverr) && !u_apb.zone_req && u_apb.commit_set == '0)
  else $error("shadow write to pending zone %0d not refused", fv_zone);

  a_fv_shadow_write_taken :
  assert property (disable iff (!rst_n)
      fv_shadow_write && init_done && !pending[fv_zone] |-> !pslverr)
  else $error("shadow write to zone %0d refused without a pending commit", fv_zone);

  a_fv_access_time :
  assert property (disable iff (!rst_n)
      fv_access && fv_waited_q >= FV_WAIT_MAX && fv_quiet_q == FV_QUIET |-> pready)
  else $error("APB access waiting %0d cycles", fv_waited_q);

endmodule

bind tcr_regs tcr_regs_chk u_regs_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .paddr        (paddr),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .pready       (pready),
    .pslverr      (pslverr),
    .snap_req     (snap.req),
    .snap_ready   (snap.ready),
    .snap_error   (snap.error),
    .zone_sel     (zone_sel),
    .zone_valid   (zone_valid),
    .init_done    (init_done),
    .pending      (pending),
    .copy_end     (u_zone.copy_end),
    .snap_end     (u_zone.snap_end),
    .op_zone      (u_zone.op_zone_q),
    .snap_wait    (u_zone.snap_wait_q),
    .copy_eligible(u_zone.copy_eligible),
    .apb_start    (u_zone.apb_start),
    .apb_req      (u_zone.apb_req),
    .apb_done     (u_zone.apb_done),
    .apb_busy     (u_zone.apb_busy),
    .transfer_busy(u_zone.transfer_busy),
    .shadow_ce    (u_zone.shadow_ce),
    .shadow_we    (u_zone.shadow_we),
    .active_ce    (u_zone.active_ce),
    .active_we    (u_zone.active_we)
);
