// Outputs of the scheduler's decisions: the job register, one fetch register
// for each class (urgent, resend, new data) offered in that order, and the
// append and arm queues, whose room the sequencer checks before a pick.
module tsh_sched_out
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic            i_clk,
  input  logic            i_rst_n,
  input  logic            i_decide,
  input  decision_t       i_dec,
  input  logic [QP_W-1:0] i_qp,
  input  append_req_t     i_append,
  input  logic            i_hold,

  output logic            o_job_busy,
  output logic            o_fetch_busy,
  output logic            o_retx_fetch_busy,
  output logic            o_urgent_fetch_busy,
  output logic            o_append_room,
  output logic            o_arm_room,

  output logic            o_fetch_valid,
  input  logic            i_fetch_ready,
  output fetch_req_t      o_fetch,

  output logic            o_append_valid,
  input  logic            i_append_ready,
  output append_req_t     o_append,
  output logic [APPEND_COUNT_W-1:0] o_append_count,

  output logic            o_arm_valid,
  input  logic            i_arm_ready,
  output logic [QP_W-1:0] o_arm_qp,

  output logic            o_job_valid,
  input  logic            i_job_ready,
  output tx_job_t         o_job
);

  localparam int OUT_DEPTH = 2;

  logic job_valid_r;
  tx_job_t job_r;
  logic fetch_valid_r;
  fetch_req_t fetch_r;
  logic urgent_fetch_valid_r;
  fetch_req_t urgent_fetch_r;
  logic retx_fetch_valid_r;
  fetch_req_t retx_fetch_r;
  logic fetch_take;
  logic fetch_withdraw_r;
  logic [1:0] offer_class;
  logic [1:0] decided_class;
  logic [APPEND_COUNT_W-1:0] append_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] arm_count;
  logic append_valid;
  logic append_offered_r;
  logic append_hold;
  logic arm_valid;
  logic arm_offered_r;
  logic arm_hold;

  // Job and fetches
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid_r <= 1'b0;
      fetch_valid_r <= 1'b0;
      fetch_withdraw_r <= 1'b0;
      urgent_fetch_valid_r <= 1'b0;
      retx_fetch_valid_r <= 1'b0;
    end else begin
      if (i_decide && i_dec.job) begin
        job_valid_r <= 1'b1;
      end else if (i_job_ready) begin
        job_valid_r <= 1'b0;
      end
      if (i_decide && i_dec.fetch && !i_dec.fetch_data.retx) begin
        fetch_valid_r <= 1'b1;
      end else if (fetch_take && !urgent_fetch_valid_r && !retx_fetch_valid_r) begin
        fetch_valid_r <= 1'b0;
      end
      if (i_decide && i_dec.fetch && i_dec.fetch_data.retx && !i_dec.fetch_data.urgent) begin
        retx_fetch_valid_r <= 1'b1;
      end else if (fetch_take && !urgent_fetch_valid_r) begin
        retx_fetch_valid_r <= 1'b0;
      end
      if (i_decide && i_dec.fetch && i_dec.fetch_data.urgent) begin
        urgent_fetch_valid_r <= 1'b1;
      end else if (fetch_take) begin
        urgent_fetch_valid_r <= 1'b0;
      end
      fetch_withdraw_r <= o_fetch_valid && !i_fetch_ready && i_decide && i_dec.fetch
                          && (decided_class > offer_class);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_decide) begin
      if (i_dec.job) begin
        job_r <= i_dec.job_data;
      end
      if (i_dec.fetch && i_dec.fetch_data.urgent) begin
        urgent_fetch_r <= i_dec.fetch_data;
      end else if (i_dec.fetch && i_dec.fetch_data.retx) begin
        retx_fetch_r <= i_dec.fetch_data;
      end else if (i_dec.fetch) begin
        fetch_r <= i_dec.fetch_data;
      end
    end
  end

  assign o_job_valid = job_valid_r;
  assign o_job = job_r;
  assign o_job_busy = job_valid_r;
  assign o_fetch_busy = fetch_valid_r;
  assign o_retx_fetch_busy = retx_fetch_valid_r;
  assign o_urgent_fetch_busy = urgent_fetch_valid_r;

  // Urgent, resend and new-data fetches have registers of their own and are
  // offered in that order, so the offer may change to a higher class before
  // it is taken. A resend fetch must never wait behind a new-data fetch: that
  // one can wait for a slot that only a pick frees, while picks can wait on
  // the arm queue and so on the retransmit manager, which waits for the
  // scheduler to take its pieces. The WQE fetch decides its ready a cycle
  // ahead from the offer it sees waiting, so the offer is withdrawn for one
  // cycle when it changes to a higher class.
  assign offer_class = urgent_fetch_valid_r ? 2'd2 : (retx_fetch_valid_r ? 2'd1 : 2'd0);
  assign decided_class = i_dec.fetch_data.urgent ? 2'd2 : (i_dec.fetch_data.retx ? 2'd1 : 2'd0);
  assign o_fetch_valid = (fetch_valid_r || retx_fetch_valid_r || urgent_fetch_valid_r)
                      && !fetch_withdraw_r;
  assign fetch_take = o_fetch_valid && i_fetch_ready;
  assign o_fetch = urgent_fetch_valid_r ? urgent_fetch_r : (retx_fetch_valid_r ? retx_fetch_r : fetch_r);

  // Append and arm queues, space reserved when the pick starts
  tsh_fifo #(
    .WIDTH($bits(append_req_t)),
    .DEPTH(APPEND_DEPTH)
  ) u_append (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_decide && i_dec.append),
    .o_push_ready(o_append_room),
    .i_push_data(i_append),
    .o_pop_valid(append_valid),
    .i_pop_ready(i_append_ready && !append_hold),
    .o_pop_data(o_append),
    .o_count(append_count)
  );

  tsh_fifo #(
    .WIDTH(QP_W),
    .DEPTH(OUT_DEPTH)
  ) u_arm (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(i_decide && i_dec.arm),
    .o_push_ready(o_arm_room),
    .i_push_data(i_qp),
    .o_pop_valid(arm_valid),
    .i_pop_ready(i_arm_ready && !arm_hold),
    .o_pop_data(o_arm_qp),
    .o_count(arm_count)
  );

  // An entry is held back only before it is first offered, so an offer is
  // never withdrawn.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      append_offered_r <= 1'b0;
      arm_offered_r <= 1'b0;
    end else begin
      append_offered_r <= o_append_valid && !i_append_ready;
      arm_offered_r <= o_arm_valid && !i_arm_ready;
    end
  end

  assign append_hold = i_hold && !append_offered_r;
  assign arm_hold = i_hold && !arm_offered_r;
  assign o_append_valid = append_valid && !append_hold;
  assign o_append_count = append_count;
  assign o_arm_valid = arm_valid && !arm_hold;

  a_job_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_job_valid && !i_job_ready) |=> (o_job_valid && $stable(o_job)));

  a_fetch_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_fetch_valid && !i_fetch_ready) |=> ((o_fetch_valid && $stable(o_fetch)) || fetch_withdraw_r));

  a_fetch_withdrawn : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fetch_withdraw_r |=> (o_fetch_valid && o_fetch.retx));

  a_retx_fetch_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (retx_fetch_valid_r && !i_fetch_ready) |=> (retx_fetch_valid_r && $stable(retx_fetch_r)));

  a_urgent_fetch_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (urgent_fetch_valid_r && !i_fetch_ready) |=> (urgent_fetch_valid_r && $stable(urgent_fetch_r)));

  a_append_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_append_valid && !i_append_ready) |=> (o_append_valid && $stable(o_append)));

  a_arm_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_arm_valid && !i_arm_ready) |=> (o_arm_valid && $stable(o_arm_qp)));

  a_out_credits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(append_count) <= OUT_DEPTH) && (int'(arm_count) <= OUT_DEPTH));

endmodule
