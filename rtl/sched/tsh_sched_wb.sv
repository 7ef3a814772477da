// Context write-back of the scheduler, decided a cycle early by the second
// copy of the decision and offered from registers. The decision cycle folds
// in the two inputs that can still change (a pause of the QP's priority and a
// busy fetch register or no room for a read-ahead).
module tsh_sched_wb
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic            i_clk,
  input  logic            i_rst_n,
  input  logic            i_last_stage,
  input  logic            i_decide,
  input  logic            i_lock,
  input  logic            i_retx_op,
  input  logic [QP_W-1:0] i_qp,
  input  logic            i_paused,
  input  decision_t       i_wr_dec,
  input  logic            i_fetch_busy,
  input  logic            i_ahead_room,
  input  ctx_sched_t      i_cap_sched,
  input  ctx_sched_ext_t  i_cap_ext,
  input  logic            i_ctx_rsp_valid,

  output logic            o_ctx_wr_valid,
  input  logic            i_ctx_wr_ready,
  output ctx_wr_t         o_ctx_wr
);

  localparam int LOCK_CYCLES = 8;

  logic wr_valid_r;
  ctx_mask_t wr_mask_r;
  ctx_sched_t wr_sched_r;
  ctx_sched_ext_t wr_ext_r;
  logic wr_hold_r;
  logic wr_slot_on_issue_r;
  logic wr_slot_lost;
  ctx_mask_t wr_mask;
  ctx_sched_t wr_sched;
  ctx_sched_ext_t wr_ext;
  logic [3:0] lock_age_r;
  logic lock_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
      wr_hold_r <= 1'b0;
      wr_slot_on_issue_r <= 1'b0;
    end else begin
      if (i_last_stage) begin
        wr_valid_r <= i_lock;
      end else if (i_ctx_wr_ready) begin
        wr_valid_r <= 1'b0;
      end
      wr_hold_r <= i_last_stage && i_wr_dec.pausable && i_paused;
      wr_slot_on_issue_r <= i_last_stage && i_wr_dec.slot_on_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_last_stage) begin
      wr_mask_r <= i_wr_dec.mask;
      wr_sched_r <= i_wr_dec.sched;
      wr_ext_r <= i_wr_dec.ext;
    end else if (i_decide) begin
      wr_mask_r <= wr_mask;
      wr_sched_r <= wr_sched;
      wr_ext_r <= wr_ext;
    end
  end

  // The pause and the fetch register are those that the job and the fetch of
  // the decision cycle see, so the hold is sampled from i_xoff as xoff_r is.
  // A paused pick writes back what it read, and a paused resend writes
  // nothing. The flags last only for the decision cycle, which folds the
  // result into the registers.
  assign wr_slot_lost = wr_slot_on_issue_r && (i_fetch_busy || !i_ahead_room);

  always_comb begin
    wr_mask = wr_mask_r;
    wr_sched = wr_sched_r;
    wr_ext = wr_ext_r;
    if (wr_slot_lost) begin
      wr_sched.slot_valid = 1'b0;
    end
    if (wr_hold_r) begin
      wr_mask = i_retx_op ? '0 : wr_mask_r;
      wr_sched = i_cap_sched;
      wr_ext = i_cap_ext;
    end
  end

  assign o_ctx_wr_valid = wr_valid_r;

  always_comb begin
    o_ctx_wr.qp = i_qp;
    o_ctx_wr.data = '0;
    o_ctx_wr.mask = wr_mask;
    o_ctx_wr.data.sched = wr_sched;
    o_ctx_wr.data.sched_ext = wr_ext;
  end

  // Lock age
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_held_r <= 1'b0;
      lock_age_r <= '0;
    end else begin
      if (i_ctx_rsp_valid && i_lock) begin
        lock_held_r <= 1'b1;
        lock_age_r <= '0;
      end else if (o_ctx_wr_valid) begin
        lock_held_r <= 1'b0;
      end else if (lock_held_r) begin
        lock_age_r <= lock_age_r + 4'd1;
      end
    end
  end

  a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_held_r |-> (lock_age_r < 4'(LOCK_CYCLES)));

  a_ctx_wr_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !i_ctx_wr_ready) |=> (o_ctx_wr_valid && $stable(o_ctx_wr)));

endmodule
