// Events and status from the data path to the register unit.
interface tcr_evt_if;
  import tcr_pkg::*;

  // sync and framing
  logic                          sync_found;
  logic                          sync_timeout;
  logic                          sector_end;
  logic                          abort;
  logic        [  BIT_IDX_W-1:0] sync_pos;
  sync_state_e                   sync_state;

  // RS decoder, at each sector's tlast acceptance or drop
  logic                          overrun;
  logic                          delivered;
  logic                          failed;
  logic        [STS_COUNT_W-1:0] corrected;
  logic        [STS_COUNT_W-1:0] erasures;

  modport sync(output sync_found, sync_timeout, sector_end, abort, sync_pos, sync_state);
  modport rsdec(output overrun, delivered, failed, corrected, erasures);
  modport regs(
      input sync_found, sync_timeout, sector_end, abort, sync_pos, sync_state,
      input overrun, delivered, failed, corrected, erasures
  );
endinterface
