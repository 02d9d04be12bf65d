// Buffer slot ownership, sequence numbers and first-beat timing of the RS decoder.
module tcr_rsdec_ctrl
  import tcr_pkg::*;
#(
    parameter int unsigned SLOT_IDX_W = $clog2(SLOTS)
) (
    input logic clk,
    input logic rst_n,
    // sector marks
    input logic found,
    input logic last_ref,
    // symbol stream
    input logic sym_valid,
    input logic [SYM_W-1:0] sym_value,
    input logic [SYM_IDX_W-1:0] sym_index,
    input logic sector_done,
    input logic sector_abort,
    input logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0] erase_count,
    input logic [INTERLEAVES-1:0][ERASE_MAX-1:0][RS_POS_W-1:0] erase_pos,
    // registered stream of the sectors that hold a slot
    output logic st_valid,
    output logic [SYM_W-1:0] st_value,
    output logic [SYM_IDX_W-1:0] st_index,
    output logic [SLOT_IDX_W-1:0] st_slot,
    output logic st_start,
    output logic st_done,
    output logic st_abort,
    output logic [INTERLEAVES-1:0][ERASE_CNT_W-1:0] st_erase_count,  // held from st_done
    output logic [INTERLEAVES-1:0][ERASE_MAX-1:0][RS_POS_W-1:0] st_erase_pos,
    // decoder
    output logic [SLOT_IDX_W-1:0] dec_slot,
    input logic dec_post,
    input logic dec_fail,
    input logic [STS_COUNT_W-1:0] dec_corrected,
    input logic [STS_COUNT_W-1:0] dec_erasures,
    // output
    input logic out_release,  // tlast beat accepted
    output logic [SLOTS-1:0] busy,
    output logic [SLOTS-1:0] decoded,
    output logic [SLOTS-1:0] due,
    output logic [SLOT_IDX_W-1:0] head,  // oldest busy slot
    output logic [SLOTS-1:0] slot_fail,
    output logic [SLOTS-1:0][STS_COUNT_W-1:0] slot_corrected,
    output logic [SLOTS-1:0][STS_COUNT_W-1:0] slot_erasures,
    output logic [SLOTS-1:0][SEQ_W-1:0] slot_seq,
    output logic [SLOTS-1:0] slot_overrun,
    // events
    output logic overrun
);

  // The count starts the cycle after last_ref, the due flag is registered and
  // the output register loads a cycle ahead of the first beat, so the preset is
  // three short of the first-beat delay.
  localparam int unsigned WAIT_W = $clog2(LATENCY_L);
  localparam logic [WAIT_W-1:0] WAIT_PRESET = WAIT_W'(LATENCY_L - LAST_REF_DELAY - 3);

  // STREAM OWNERSHIP
  // A mark can come before the previous sector's done, so the stream keeps the
  // sector receiving symbols (current) and one sector behind it (next).
  logic                  cur_valid;
  logic                  cur_drop;
  logic                  cur_last_ref;
  logic [SLOT_IDX_W-1:0] cur_slot;
  logic                  next_valid;
  logic                  next_drop;
  logic [SLOT_IDX_W-1:0] next_slot;

  logic                  full;
  logic                  take;
  logic [SLOT_IDX_W-1:0] free_slot;
  logic                  cur_kept;
  logic                  retire;
  logic                  advance;
  logic                  start_kept;
  logic                  sym_take;
  logic                  done_take;
  logic                  abort_take;
  logic                  last_ref_take;

  assign full = &busy;
  assign free_slot = busy[0] ? SLOT_IDX_W'(1) : SLOT_IDX_W'(0);
  assign take = found & ~full;
  assign overrun = found & full & rst_n;

  assign cur_kept = cur_valid & ~cur_drop;
  assign retire = cur_valid & (sector_done | sector_abort);
  assign advance = retire | ~cur_valid;
  assign start_kept = advance & (next_valid ? ~next_drop : take);
  assign sym_take = sym_valid & cur_kept;
  assign done_take = sector_done & cur_kept;
  assign abort_take = sector_abort & cur_kept;
  assign last_ref_take = last_ref & cur_kept & ~cur_last_ref;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid    <= 1'b0;
      cur_drop     <= 1'b0;
      cur_last_ref <= 1'b0;
      cur_slot     <= '0;
      next_valid   <= 1'b0;
      next_drop    <= 1'b0;
      next_slot    <= '0;
    end else if (advance) begin
      cur_last_ref <= 1'b0;
      if (next_valid) begin
        cur_valid  <= 1'b1;
        cur_drop   <= next_drop;
        cur_slot   <= next_slot;
        next_valid <= found;
        next_drop  <= full;
        next_slot  <= free_slot;
      end else begin
        cur_valid <= found;
        cur_drop  <= full;
        cur_slot  <= free_slot;
      end
    end else begin
      if (last_ref_take) begin
        cur_last_ref <= 1'b1;
      end
      if (found) begin
        next_valid <= 1'b1;
        next_drop  <= full;
        next_slot  <= free_slot;
      end
    end
  end

  // REGISTERED STREAM
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      st_valid <= 1'b0;
      st_start <= 1'b0;
      st_done  <= 1'b0;
      st_abort <= 1'b0;
      st_slot  <= '0;
      dec_slot <= '0;
    end else begin
      st_valid <= sym_take;
      st_start <= start_kept;
      st_done  <= done_take;
      st_abort <= abort_take;
      st_slot  <= cur_slot;
      if (done_take) begin
        dec_slot <= cur_slot;
      end
    end
  end

  always_ff @(posedge clk) begin
    st_value <= sym_value;
    st_index <= sym_index;
  end

  always_ff @(posedge clk) begin
    if (done_take) begin
      st_erase_count <= erase_count;
      st_erase_pos   <= erase_pos;
    end
  end

  // SEQUENCE AND OVERRUN
  // A dropped sector's flag goes back to pending if the sector carrying it is
  // aborted, so it reaches the next delivered sector.
  logic [SEQ_W-1:0] seq_count;
  logic             lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_count <= '0;
      lost      <= 1'b0;
    end else begin
      if (found) begin
        seq_count <= seq_count + SEQ_W'(1);
      end
      if (overrun) begin
        lost <= 1'b1;
      end else if (take) begin
        lost <= 1'b0;
      end else if (abort_take && slot_overrun[cur_slot]) begin
        lost <= 1'b1;
      end
    end
  end

  // SLOT STATE
  logic [SLOTS-1:0]             waiting;
  logic [SLOTS-1:0][WAIT_W-1:0] wait_count;
  logic [SLOTS-1:0]             release_slot;
  logic [SLOTS-1:0]             alloc;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign alloc[s] = take & (free_slot == SLOT_IDX_W'(s));
    assign release_slot[s] = (out_release & (head == SLOT_IDX_W'(s)))
        | (abort_take & (cur_slot == SLOT_IDX_W'(s)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        busy[s]         <= 1'b0;
        waiting[s]      <= 1'b0;
        wait_count[s]   <= '0;
        due[s]          <= 1'b0;
        decoded[s]      <= 1'b0;
        slot_overrun[s] <= 1'b0;
      end else if (alloc[s]) begin
        busy[s]         <= 1'b1;
        waiting[s]      <= 1'b0;
        due[s]          <= 1'b0;
        decoded[s]      <= 1'b0;
        slot_overrun[s] <= lost;
      end else begin
        if (release_slot[s]) begin
          busy[s] <= 1'b0;
        end
        if (last_ref_take && cur_slot == SLOT_IDX_W'(s)) begin
          waiting[s]    <= 1'b1;
          wait_count[s] <= WAIT_PRESET;
        end else if (waiting[s]) begin
          if (wait_count[s] == '0) begin
            waiting[s] <= 1'b0;
            due[s]     <= 1'b1;
          end else begin
            wait_count[s] <= wait_count[s] - WAIT_W'(1);
          end
        end
        if (dec_post && dec_slot == SLOT_IDX_W'(s)) begin
          decoded[s] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (alloc[s]) begin
        slot_seq[s] <= seq_count;
      end
      if (dec_post && dec_slot == SLOT_IDX_W'(s)) begin
        slot_fail[s]      <= dec_fail;
        slot_corrected[s] <= dec_corrected;
        slot_erasures[s]  <= dec_erasures;
      end
    end
  end

  // OUTPUT ORDER
  // The head moves to the other slot when it is freed, and to a new sector
  // when no slot is busy.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
    end else if (release_slot[head]) begin
      head <= ~head;
    end else if (take && !busy[head]) begin
      head <= free_slot;
    end
  end

endmodule
