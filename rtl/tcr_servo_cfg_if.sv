// Register values, control requests, status and events between the servo registers and the sequencer.
interface tcr_servo_cfg_if;
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  // live values, with the zone entry and zone of zone_sel in this clock
  servo_cfg_t live;
  logic enable;
  logic enable_set;  // pulse, write completing this clock sets enable from 0
  logic enable_clear;  // pulse, write completing this clock clears enable
  logic search_write;  // pulse, write of CTRL.search = 1 completing this clock

  // timebase and status
  logic [TB_W-1:0] timebase;  // 8n in clock n
  servo_mode_e mode;
  logic gate;
  logic [MISS_W-1:0] misses;
  logic expected_held;
  logic [WEDGE_W-1:0] expected;
  logic [PERIOD_W-1:0] period_est;
  logic [EVENTS-1:0] events;  // pulses, high in the clock of the port event

  modport regs(
      output live, enable, enable_set, enable_clear, search_write,
      input timebase, mode, gate, misses, expected_held, expected, period_est, events
  );
  modport seq(
      input live, enable, enable_set, enable_clear, search_write,
      output timebase, mode, gate, misses, expected_held, expected, period_est, events
  );
endinterface
