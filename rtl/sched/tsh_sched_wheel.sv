// Pacing wheel. Parked QPs hang in buckets threaded through the scheduler's
// link RAM, and each bucket keeps its head and tail here. A bucket falls due
// every TICKS_PER_SLOT ticks, and the scheduler splices it whole onto the
// wake queue, so a parked QP costs nothing until its slot comes round. A sweep
// offers every nonempty bucket in turn, to take a flushed QP's link off the
// wheel early.
module tsh_sched_wheel
  import tsh_pkg::*;
#(
  parameter int SLOTS = 256,
  parameter int TICKS_PER_SLOT = 4,
  localparam int SLOT_IDX_W = $clog2(SLOTS),
  localparam int TICK_COUNT_W = $clog2(TICKS_PER_SLOT)
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_tick,

  output logic            o_due,
  output logic            o_due_nonempty,
  output logic [QP_W-1:0] o_due_head,
  output logic [QP_W-1:0] o_due_tail,
  input  logic            i_due_taken,
  input  logic            i_sweep,

  output logic [SLOT_IDX_W-1:0] o_now,
  input  logic [SLOT_IDX_W-1:0] i_park_slot,
  output logic                  o_park_nonempty,
  output logic [      QP_W-1:0] o_park_tail,
  input  logic                  i_park_valid,
  input  logic [      QP_W-1:0] i_park_qp
);

  logic [TICK_COUNT_W-1:0] tick_count_r;
  logic [1:0] owed_r;
  logic [SLOT_IDX_W-1:0] now_r;
  logic [SLOT_IDX_W-1:0] due_slot;
  logic [SLOTS-1:0] nonempty_r;
  logic [QP_W-1:0] head_r[SLOTS];
  logic [QP_W-1:0] tail_r[SLOTS];
  logic boundary;
  logic owed;
  logic sweep_r;
  logic sweep_hit_r;
  logic [SLOT_IDX_W-1:0] sweep_slot_r;
  logic [SLOT_IDX_W:0] sweep_left_r;
  logic sweep_step;
  logic [SLOT_IDX_W-1:0] offer_slot;

  assign boundary = i_tick && (tick_count_r == TICK_COUNT_W'(TICKS_PER_SLOT - 1));
  assign due_slot = now_r + SLOT_IDX_W'(1);
  assign owed = (owed_r != 2'd0);

  // Slot boundaries go ahead of the sweep
  assign offer_slot = owed ? due_slot : sweep_slot_r;
  assign o_due = owed || sweep_hit_r;
  assign o_due_nonempty = nonempty_r[offer_slot];
  assign o_due_head = head_r[offer_slot];
  assign o_due_tail = tail_r[offer_slot];
  assign o_now = now_r;
  assign o_park_nonempty = nonempty_r[i_park_slot];
  assign o_park_tail = tail_r[i_park_slot];

  // Slot clock and bucket flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tick_count_r <= '0;
      owed_r <= '0;
      now_r <= '0;
      nonempty_r <= '0;
    end else begin
      if (i_tick) begin
        tick_count_r <= tick_count_r + TICK_COUNT_W'(1);
      end
      owed_r <= owed_r + 2'(boundary) - 2'(i_due_taken && owed);
      if (i_due_taken && owed) begin
        now_r <= due_slot;
        nonempty_r[due_slot] <= 1'b0;
      end else if (i_due_taken) begin
        nonempty_r[sweep_slot_r] <= 1'b0;
      end
      if (i_park_valid) begin
        nonempty_r[i_park_slot] <= 1'b1;
      end
    end
  end

  // Sweep, one bucket a cycle. A bucket found nonempty is offered until the
  // scheduler splices it. A bucket that the slot clock splices first is then
  // offered empty, and that splice does nothing.
  assign sweep_step = sweep_r && (sweep_hit_r ? (i_due_taken && !owed) : !nonempty_r[sweep_slot_r]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_r <= 1'b0;
      sweep_hit_r <= 1'b0;
      sweep_slot_r <= '0;
      sweep_left_r <= '0;
    end else if (i_sweep) begin
      sweep_r <= 1'b1;
      sweep_hit_r <= 1'b0;
      sweep_left_r <= (SLOT_IDX_W + 1)'(SLOTS);
    end else if (sweep_step) begin
      sweep_hit_r <= 1'b0;
      sweep_slot_r <= sweep_slot_r + SLOT_IDX_W'(1);
      sweep_left_r <= sweep_left_r - (SLOT_IDX_W + 1)'(1);
      sweep_r <= (sweep_left_r != (SLOT_IDX_W + 1)'(1));
    end else if (sweep_r && !sweep_hit_r) begin
      sweep_hit_r <= 1'b1;
    end
  end

  // Bucket ends are read only while the bucket's flag is set
  always_ff @(posedge i_clk) begin
    if (i_park_valid) begin
      tail_r[i_park_slot] <= i_park_qp;
      if (!nonempty_r[i_park_slot]) begin
        head_r[i_park_slot] <= i_park_qp;
      end
    end
  end

  a_park_not_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_park_valid && i_due_taken));

  a_taken_when_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_due_taken |-> o_due);

  a_sweep_hit_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sweep_hit_r |-> sweep_r);

  a_owed_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r != 2'd3);

  a_park_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_park_valid |-> (i_park_slot != now_r));

endmodule
