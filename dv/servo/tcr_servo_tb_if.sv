interface tcr_servo_tb_if (
    input logic clk
);
  import tcr_pkg::*;
  import tcr_servo_pkg::*;

  logic                        rst_n;
  longint                      cycle;  // bench only

  // SAMPLES
  logic [     LANES*ADC_W-1:0] adc_data;
  logic [          ZONE_W-1:0] zone_sel;

  // GATE AND RESULT
  logic                        servo_gate;
  logic                        srv_valid;
  logic                        srv_found;
  logic                        srv_coasted;
  logic                        srv_lost;
  logic                        srv_zone_change;
  logic                        srv_restart;
  logic                        srv_parity_err;
  logic                        srv_wedge_mismatch;
  logic                        srv_zero_den;
  logic [                 1:0] srv_mode;
  logic [          ZONE_W-1:0] srv_zone;
  logic [         TRACK_W-1:0] srv_track;
  logic [         WEDGE_W-1:0] srv_wedge;
  logic [       SRV_REL_W-1:0] srv_rel_min;
  logic [           AMP_W-1:0] srv_a;
  logic [           AMP_W-1:0] srv_b;
  logic [           AMP_W-1:0] srv_c;
  logic [           AMP_W-1:0] srv_d;
  logic [          DIFF_W-1:0] srv_n;
  logic [          DIFF_W-1:0] srv_q;
  logic [           PES_W-1:0] srv_pes_n;
  logic [           PES_W-1:0] srv_pes_q;
  logic [                31:0] srv_anchor;
  logic [                31:0] srv_interval;

  // EVENTS
  logic                        evt_sam_found;
  logic                        evt_result;
  logic                        evt_miss;
  logic                        evt_lost;
  logic                        evt_search_timeout;
  logic                        evt_late_gate;
  logic                        evt_zone_change;

  // APB
  logic [SERVO_APB_ADDR_W-1:0] paddr;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [      APB_DATA_W-1:0] pwdata;
  logic [                 3:0] pstrb;
  logic [                 2:0] pprot;
  logic [      APB_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
endinterface
