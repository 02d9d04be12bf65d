// Zone table engine with the shadow and active banks.
module tcr_regs_zone
  import tcr_pkg::*;
#(
    localparam int unsigned PART_W = $clog2(ZONE_WORD_W / APB_DATA_W)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic            [         ZONE_W-1:0] zone_sel,
    // register file
    input  logic                                  apb_req,
    input  logic                                  apb_write,
    input  logic                                  apb_bank_active,
    input  logic            [ZONE_RAM_ADDR_W-1:0] apb_addr,
    input  logic            [         PART_W-1:0] apb_part,
    input  logic            [     APB_DATA_W-1:0] apb_wdata,
    input  logic            [   APB_DATA_W/8-1:0] apb_strb,
    output logic                                  apb_done,
    output logic            [     APB_DATA_W-1:0] apb_rdata,
    input  logic            [          ZONES-1:0] commit_set,
    input  logic            [          ZONES-1:0] zone_valid,
    output logic            [          ZONES-1:0] pending,
    output logic                                  init_done,
    // snapshot
           tcr_snap_if.regs                       snap
);

  localparam int unsigned PARTS = ZONE_WORD_W / APB_DATA_W;
  localparam int unsigned WORD_W = $clog2(ZONE_WORDS);
  localparam int unsigned STEP_W = WORD_W + 1;
  localparam logic [STEP_W-1:0] LAST_READ_STEP = STEP_W'(ZONE_WORDS - 1);
  localparam logic [STEP_W-1:0] LAST_TRANSFER_STEP = STEP_W'(ZONE_WORDS);
  localparam logic [STEP_W-1:0] LAST_APB_STEP = STEP_W'(1);
  localparam logic [ZONE_RAM_ADDR_W-1:0] LAST_CLEAR_ADDR = ZONE_RAM_ADDR_W'(ZONE_CLEAR_CYCLES - 1);

  // One operation owns both banks at a time. A transfer (copy or snapshot) reads word s in
  // step s and writes or captures it in step s + 1; an APB access reads in step 0 and writes
  // or captures in step 1.
  typedef enum logic [2:0] {
    OP_CLEAR,
    OP_IDLE,
    OP_COPY,
    OP_SNAP,
    OP_APB_READ,
    OP_APB_WRITE
  } op_e;

  op_e                        op_q;
  logic [ZONE_RAM_ADDR_W-1:0] clear_addr_q;
  logic [         STEP_W-1:0] step_q;
  logic [         ZONE_W-1:0] op_zone_q;
  logic                       op_capture_q;  // the copy also feeds the snapshot
  logic [         WORD_W-1:0] read_word;
  logic [         WORD_W-1:0] write_word;

  logic                       transfer_busy;
  logic                       apb_busy;
  logic                       transfer_end;
  logic                       copy_end;
  logic                       snap_end;
  logic                       snap_start;
  logic                       copy_start;
  logic                       apb_start;
  logic                       apb_done_q;
  logic [     APB_DATA_W-1:0] apb_rdata_q;

  logic                       snap_wait_q;  // valid request not yet started
  logic                       snap_copy_q;  // zone was pending in the request cycle
  logic [         ZONE_W-1:0] snap_zone_q;
  logic                       snap_ready_q;
  logic                       snap_error_q;
  logic [         SNAP_W-1:0] snap_data_q;
  logic                       request_valid;
  logic                       use_valid_q;
  logic [         ZONE_W-1:0] use_zone_q;
  logic [          ZONES-1:0] in_use;
  logic [          ZONES-1:0] copy_eligible;
  logic [         ZONE_W-1:0] copy_zone;
  logic [          ZONES-1:0] copy_done_mask;
  logic [          ZONES-1:0] pending_q;

  logic                       shadow_ce;
  logic                       shadow_we;
  logic [ZONE_RAM_ADDR_W-1:0] shadow_addr;
  logic [    ZONE_WORD_W-1:0] shadow_wdata;
  logic [    ZONE_WORD_W-1:0] shadow_rdata;
  logic                       active_ce;
  logic                       active_we;
  logic [ZONE_RAM_ADDR_W-1:0] active_addr;
  logic [    ZONE_WORD_W-1:0] active_wdata;
  logic [    ZONE_WORD_W-1:0] active_rdata;
  logic [    ZONE_WORD_W-1:0] merged;
  logic [    ZONE_WORD_W-1:0] bank_rdata;

  // OPERATION STATUS
  assign read_word = step_q[WORD_W-1:0];
  assign write_word = WORD_W'(step_q - 1'b1);
  assign transfer_busy = op_q == OP_COPY || op_q == OP_SNAP;
  assign apb_busy = op_q == OP_APB_READ || op_q == OP_APB_WRITE;
  assign transfer_end = transfer_busy && step_q == LAST_TRANSFER_STEP;
  assign copy_end = transfer_end && op_q == OP_COPY;
  assign snap_end = transfer_end && op_capture_q;
  assign init_done = op_q != OP_CLEAR;

  // IN USE AND COPY CANDIDATES
  always_comb begin
    for (int unsigned zone = 0; zone < ZONES; zone++) begin
      in_use[zone] = use_valid_q && snap.active && use_zone_q == ZONE_W'(zone);
    end
  end

  assign copy_eligible = pending_q & ~in_use;

  always_comb begin
    copy_zone = '0;
    for (int unsigned zone = ZONES; zone > 0; zone--) begin
      if (copy_eligible[zone-1]) begin
        copy_zone = ZONE_W'(zone - 1);
      end
    end
  end

  // ARBITRATION
  // Priority: clear, snapshot (with its copy), commit copies, APB. Nothing new starts in a
  // request cycle, so the snapshot waits at most for the operation already running.
  assign snap_start = op_q == OP_IDLE && snap_wait_q;
  assign copy_start = op_q == OP_IDLE && !snap_wait_q && !snap.req && |copy_eligible;
  assign apb_start = op_q == OP_IDLE && !snap_wait_q && !snap.req && !(|copy_eligible) &&
      apb_req && !apb_done_q;

  // SEQUENCER
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_q         <= OP_CLEAR;
      clear_addr_q <= '0;
      step_q       <= '0;
      op_zone_q    <= '0;
      op_capture_q <= 1'b0;
    end else begin
      case (op_q)
        OP_CLEAR: begin
          clear_addr_q <= clear_addr_q + 1'b1;
          if (clear_addr_q == LAST_CLEAR_ADDR) begin
            op_q <= OP_IDLE;
          end
        end
        OP_IDLE: begin
          step_q <= '0;
          if (snap_start) begin
            op_q         <= snap_copy_q ? OP_COPY : OP_SNAP;
            op_zone_q    <= snap_zone_q;
            op_capture_q <= 1'b1;
          end else if (copy_start) begin
            op_q         <= OP_COPY;
            op_zone_q    <= copy_zone;
            op_capture_q <= 1'b0;
          end else if (apb_start) begin
            op_q <= apb_write ? OP_APB_WRITE : OP_APB_READ;
          end
        end
        OP_COPY, OP_SNAP: begin
          step_q <= step_q + 1'b1;
          if (transfer_end) begin
            op_q <= OP_IDLE;
          end
        end
        OP_APB_READ, OP_APB_WRITE: begin
          step_q <= step_q + 1'b1;
          if (step_q == LAST_APB_STEP) begin
            op_q <= OP_IDLE;
          end
        end
        default: op_q <= OP_IDLE;
      endcase

      // A newer request makes the transfer in flight stale. A copy still runs to its end.
      if (snap.req) begin
        op_capture_q <= 1'b0;
      end
    end
  end

  // SHADOW BANK PORT
  always_comb begin
    shadow_ce   = 1'b0;
    shadow_we   = 1'b0;
    shadow_addr = {op_zone_q, read_word};
    case (op_q)
      OP_CLEAR: begin
        shadow_ce   = 1'b1;
        shadow_we   = 1'b1;
        shadow_addr = clear_addr_q;
      end
      OP_COPY: begin
        shadow_ce = step_q <= LAST_READ_STEP;
      end
      OP_APB_READ: begin
        shadow_ce   = !apb_bank_active && step_q == '0;
        shadow_addr = apb_addr;
      end
      OP_APB_WRITE: begin
        shadow_ce   = 1'b1;
        shadow_we   = step_q == LAST_APB_STEP;
        shadow_addr = apb_addr;
      end
      default: ;
    endcase
    shadow_ce = shadow_ce && rst_n;
  end

  assign shadow_wdata = op_q == OP_APB_WRITE ? merged : '0;

  // ACTIVE BANK PORT
  always_comb begin
    active_ce   = 1'b0;
    active_we   = 1'b0;
    active_addr = {op_zone_q, read_word};
    case (op_q)
      OP_CLEAR: begin
        active_ce   = 1'b1;
        active_we   = 1'b1;
        active_addr = clear_addr_q;
      end
      OP_COPY: begin
        active_ce   = step_q != '0;
        active_we   = 1'b1;
        active_addr = {op_zone_q, write_word};
      end
      OP_SNAP: begin
        active_ce = step_q <= LAST_READ_STEP;
      end
      OP_APB_READ: begin
        active_ce   = apb_bank_active && step_q == '0;
        active_addr = apb_addr;
      end
      default: ;
    endcase
    active_ce = active_ce && rst_n;
  end

  assign active_wdata = op_q == OP_COPY ? shadow_rdata : '0;

  // BANKS
  tcr_ram_sp #(
      .DEPTH(ZONE_RAM_DEPTH),
      .WIDTH(ZONE_WORD_W)
  ) u_shadow (
      .clk  (clk),
      .ce   (shadow_ce),
      .we   (shadow_we),
      .addr (shadow_addr),
      .wdata(shadow_wdata),
      .rdata(shadow_rdata)
  );

  tcr_ram_sp #(
      .DEPTH(ZONE_RAM_DEPTH),
      .WIDTH(ZONE_WORD_W)
  ) u_active (
      .clk  (clk),
      .ce   (active_ce),
      .we   (active_we),
      .addr (active_addr),
      .wdata(active_wdata),
      .rdata(active_rdata)
  );

  // APB WORD ACCESS
  // The macro has no write mask, so a write merges the strobed bytes into the word read in step 0.
  always_comb begin
    merged = shadow_rdata;
    for (int unsigned part = 0; part < PARTS; part++) begin
      for (int unsigned lane = 0; lane < APB_DATA_W / 8; lane++) begin
        if (apb_part == PART_W'(part) && apb_strb[lane]) begin
          merged[part*APB_DATA_W+lane*8+:8] = apb_wdata[lane*8+:8];
        end
      end
    end
  end

  assign bank_rdata = apb_bank_active ? active_rdata : shadow_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_done_q  <= 1'b0;
      apb_rdata_q <= '0;
    end else begin
      apb_done_q <= apb_busy && step_q == LAST_APB_STEP;
      if (op_q == OP_APB_READ && step_q == LAST_APB_STEP) begin
        apb_rdata_q <= bank_rdata[apb_part*APB_DATA_W+:APB_DATA_W];
      end
    end
  end

  assign apb_done = apb_done_q;
  assign apb_rdata = apb_rdata_q;

  // COMMIT PENDING
  // A commit to a zone already pending has no effect, so it cannot survive the copy's end.
  assign copy_done_mask = copy_end ? ZONES'(1) << op_zone_q : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~copy_done_mask) | (commit_set & ~pending_q);
    end
  end

  assign pending = pending_q;

  // SNAPSHOT REQUEST
  assign request_valid = snap.req && zone_valid[zone_sel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_wait_q  <= 1'b0;
      snap_copy_q  <= 1'b0;
      snap_zone_q  <= '0;
      snap_ready_q <= 1'b0;
      snap_error_q <= 1'b0;
      use_valid_q  <= 1'b0;
      use_zone_q   <= '0;
    end else begin
      snap_error_q <= snap.req && !zone_valid[zone_sel];
      // A commit completing in the request cycle is left for a later snapshot.
      if (snap.req) begin
        snap_wait_q  <= request_valid;
        snap_copy_q  <= pending_q[zone_sel];
        snap_zone_q  <= zone_sel;
        snap_ready_q <= 1'b0;
      end else begin
        if (snap_start) begin
          snap_wait_q <= 1'b0;
        end
        if (snap_end) begin
          snap_ready_q <= 1'b1;
        end
      end
      if (request_valid) begin
        use_valid_q <= 1'b1;
        use_zone_q  <= zone_sel;
      end
    end
  end

  // SNAPSHOT DATA
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_data_q <= '0;
    end else if (transfer_busy && op_capture_q && step_q != '0) begin
      snap_data_q[write_word*ZONE_WORD_W+:ZONE_WORD_W] <= op_q == OP_COPY ? shadow_rdata : active_rdata;
    end
  end

  assign snap.ready = snap_ready_q;
  assign snap.error = snap_error_q;
  assign snap.data  = snap_data_q;

endmodule
