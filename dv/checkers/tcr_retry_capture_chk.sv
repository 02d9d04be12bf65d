// Bound checker of the retry capture: input protocol and slot ownership.
module tcr_retry_capture_chk
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // input
    input logic                  s_sym_valid,
    input logic                  s_sym_last,
    // sector state
    input logic                  active,
    input logic                  held,
    input logic [SLOT_IDX_W-1:0] cur_slot,
    input logic [ SYM_IDX_W-1:0] count,
    input logic [ SYM_IDX_W-1:0] sym_index,
    input logic                  begin_sector,
    input logic                  next_sym,
    // slots
    input logic [     SLOTS-1:0] busy,
    input logic                  take,
    input logic [SLOT_IDX_W-1:0] free_slot,
    input logic                  drop_cur,
    input logic                  release_valid,
    input logic [SLOT_IDX_W-1:0] release_slot,
    input logic                  complete,
    input logic [SLOT_IDX_W-1:0] complete_slot,
    // events
    input logic                  evt_overrun,
    input logic                  evt_protocol,
    input logic                  evt_captured
);

  localparam logic [SYM_IDX_W-1:0] LAST_INDEX = SYM_IDX_W'(SECTOR_SYMS - 1);

  default clocking cb @(posedge clk);
  endclocking

  // INPUT PROTOCOL
  a_count_bound :
  assert property (disable iff (!rst_n) active |-> count <= LAST_INDEX)
  else $error("sector symbol count passed the last symbol");

  a_index_bound :
  assert property (disable iff (!rst_n) begin_sector || next_sym |-> sym_index <= LAST_INDEX)
  else $error("symbol index beyond the sector");

  a_captured_last :
  assert property (disable iff (!rst_n)
      evt_captured |-> s_sym_valid && s_sym_last && next_sym && sym_index == LAST_INDEX && held)
  else $error("sector completed other than on symbol 3,439 with last");

  a_last_ends :
  assert property (disable iff (!rst_n) next_sym && sym_index == LAST_INDEX |=> !active)
  else $error("sector still active after its symbol 3,439");

  a_events_in_reset :
  assert property (!rst_n |-> !evt_overrun && !evt_protocol && !evt_captured)
  else $error("capture event pulse in reset");

  // SLOT OWNERSHIP
  a_take_free :
  assert property (disable iff (!rst_n) take |-> !busy[free_slot])
  else $error("slot taken while busy");

  a_overrun_full :
  assert property (disable iff (!rst_n) evt_overrun |-> &busy && !take)
  else $error("overrun with a free slot");

  a_held_busy :
  assert property (disable iff (!rst_n) active && held |-> busy[cur_slot])
  else $error("sector in progress holds a slot that is not busy");

  a_release_busy :
  assert property (disable iff (!rst_n) release_valid |-> busy[release_slot])
  else $error("release of a free slot");

  a_complete_busy :
  assert property (disable iff (!rst_n) complete |-> busy[complete_slot])
  else $error("completion of a free slot");

  // A slot is set only by its take and cleared only by its drop or release,
  // apart from reset. The reset terms are sampled in the antecedent because
  // simulators differ in when disable iff sees a reset edge.
  logic [SLOTS-1:0] busy_before;
  logic [SLOTS-1:0] taken_before;
  logic [SLOTS-1:0] freed_before;
  logic             reset_before;

  always_ff @(posedge clk) begin
    busy_before  <= busy;
    reset_before <= !rst_n;
    for (int s = 0; s < SLOTS; s++) begin
      taken_before[s] <= take && free_slot == SLOT_IDX_W'(s);
      freed_before[s] <= (drop_cur && cur_slot == SLOT_IDX_W'(s))
          || (release_valid && release_slot == SLOT_IDX_W'(s));
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_busy_cleared :
    assert property (rst_n && !reset_before && busy_before[s] && !busy[s] |-> freed_before[s])
    else $error("slot %0d freed without its drop or release", s);

    a_busy_set :
    assert property (rst_n && !reset_before && !busy_before[s] && busy[s] |-> taken_before[s])
    else $error("slot %0d busy without a take", s);
  end

endmodule

bind tcr_retry_capture tcr_retry_capture_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_sym_valid  (s_sym_valid),
    .s_sym_last   (s_sym_last),
    .active       (active),
    .held         (held),
    .cur_slot     (cur_slot),
    .count        (count),
    .sym_index    (sym_index),
    .begin_sector (begin_sector),
    .next_sym     (next_sym),
    .busy         (busy),
    .take         (take),
    .free_slot    (free_slot),
    .drop_cur     (drop_cur),
    .release_valid(slot.release_valid),
    .release_slot (slot.release_slot),
    .complete     (slot.complete),
    .complete_slot(slot.complete_slot),
    .evt_overrun  (evt.overrun),
    .evt_protocol (evt.protocol),
    .evt_captured (evt.captured)
);
