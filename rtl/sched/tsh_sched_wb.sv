// Context write-backs of the scheduler, queued at the decision and offered
// from the queue's head, one for each lock. The cache's write-back hold has an
// entry for each of the scheduler's locks, so the head is taken when offered.
module tsh_sched_wb
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic            i_clk,
  input  logic            i_rst_n,
  input  logic            i_decide,
  input  logic            i_lock,
  input  logic [QP_W-1:0] i_qp,
  input  decision_t       i_dec,
  input  logic            i_ctx_rsp_valid,
  input  logic            i_ctx_rsp_lock,

  output logic            o_ctx_wr_valid,
  input  logic            i_ctx_wr_ready,
  output ctx_wr_t         o_ctx_wr,
  output logic [$clog2(OPS+1)-1:0] o_count
);

  localparam int LOCK_CYCLES = 8;
  localparam int AGE_W = 4;

  ctx_wr_t wr_data;
  logic push_ready;

  always_comb begin
    wr_data.qp = i_qp;
    wr_data.data = '0;
    wr_data.mask = i_dec.mask;
    wr_data.data.sched = i_dec.sched;
    wr_data.data.sched_ext = i_dec.ext;
  end

  tsh_fifo #(
    .WIDTH($bits(ctx_wr_t)),
    .DEPTH(OPS)
  ) u_queue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_decide && i_lock),
    .o_push_ready(push_ready),
    .i_push_data(wr_data),
    .o_pop_valid(o_ctx_wr_valid),
    .i_pop_ready(i_ctx_wr_ready),
    .o_pop_data(o_ctx_wr),
    .o_count(o_count)
  );

  // Lock age, from each locked response to the offer of its write-back. Locks
  // are answered and written back in the same order, so ages sit in a queue.
  logic [AGE_W-1:0] age_r[OPS];
  logic [OPS-1:0] age_valid_r;
  logic [$clog2(OPS)-1:0] age_wr_r;
  logic [$clog2(OPS)-1:0] age_rd_r;
  logic offered_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_valid_r <= '0;
      age_wr_r <= '0;
      age_rd_r <= '0;
      offered_r <= 1'b0;
    end else begin
      for (int i = 0; i < OPS; i++) begin
        if (age_valid_r[i] && age_r[i] != '1) begin
          age_r[i] <= age_r[i] + AGE_W'(1);
        end
      end
      if (i_ctx_rsp_valid && i_ctx_rsp_lock) begin
        age_valid_r[age_wr_r] <= 1'b1;
        age_r[age_wr_r] <= '0;
        age_wr_r <= age_wr_r + 1'b1;
      end
      if (o_ctx_wr_valid && !offered_r && age_valid_r[age_rd_r]) begin
        age_valid_r[age_rd_r] <= 1'b0;
        age_rd_r <= age_rd_r + 1'b1;
      end
      offered_r <= o_ctx_wr_valid && !i_ctx_wr_ready;
    end
  end

  a_lock_age : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    age_valid_r[age_rd_r] |-> (int'(age_r[age_rd_r]) < LOCK_CYCLES));

  a_wb_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_decide && i_lock) |-> push_ready);

  a_ctx_wr_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_wr_valid && !i_ctx_wr_ready) |=> (o_ctx_wr_valid && $stable(o_ctx_wr)));

endmodule
