// Zone snapshot from the register unit to every data path unit.
interface tcr_snap_if;
  import tcr_pkg::*;

  logic              req;  // one cycle, sector start; zone_sel is sampled in this cycle
  logic              active;  // a read is in progress
  logic              ready;  // snapshot holds the current sector's zone
  logic              error;  // one cycle, selected zone not valid
  logic [SNAP_W-1:0] data;

  modport regs(input req, active, output ready, error, data);
  modport requester(output req, active, input ready, error, data);
  modport unit(input ready, error, data);
endinterface
