// Expiry rules of the retransmit manager, the D2 stage of a wheel visit. From
// the locked context and the D1 sums it picks the first rule that fits:
// resend the old PSNs that are not known received, probe for a fresh ACK,
// hold young PSNs, probe for credit or leave the wheel. It also decides when
// the QP is only linked again, parked for a pause or a full range queue, and
// when the visit migrates.
module tsh_retx_expiry
  import tsh_pkg::*;
(
  input  logic [QP_W-1:0]       i_qp,
  input  ctx_t                  i_ctx,
  input  logic [8:0]            i_outstanding,
  input  logic                  i_job_young,
  input  logic                  i_due,
  input  logic                  i_blocked,
  input  logic                  i_paused,
  input  logic                  i_aside_held,
  input  logic [PSN_W-1:0]      i_resend_lo,
  input  logic [PSN_W-1:0]      i_mark_lo,
  input  logic                  i_range_room,
  input  logic [PSN_W-1:0]      i_next_m1,
  input  logic [DEADLINE_W-1:0] i_now_rto,
  input  logic [DEADLINE_W-1:0] i_deadline_rto,
  input  logic [DEADLINE_W-1:0] i_young_deadline,

  output ctx_retx_t             o_retx,
  output logic [DEADLINE_W-1:0] o_deadline,
  output logic                  o_link,
  output retx_link_e            o_link_list,
  output logic                  o_expiry,
  output logic                  o_range,
  output loss_range_t           o_range_data,
  output logic                  o_hi_add,
  output logic [8:0]            o_hi_offset,
  output logic                  o_retry_exceeded,
  input  logic                  i_quiesce
);

  function automatic logic [8:0] min9(input logic [8:0] a, input logic [8:0] b);
    return (a < b) ? a : b;
  endfunction

  always_comb begin
    ctx_t       c;
    logic [8:0] outstanding;
    logic [8:0] epsn_off;
    logic [8:0] young_count;
    logic [8:0] old_end;
    logic [8:0] hole_end;
    logic [8:0] resend_end;
    logic [8:0] resend_cap;
    logic [8:0] go_back_end;
    logic       all_young;
    logic       from_mark;
    logic [8:0] resend_start;
    logic       count_retry;
    logic [3:0] retry_next;
    logic       live;
    logic       blocked;
    logic       has_work;

    c           = i_ctx;
    outstanding = i_outstanding;
    live        = (c.db.state == QPS_RTS);
    has_work    = (c.sched.sq_ci != c.db.sq_pi) || c.sched.wr_active;
    blocked     = has_work && i_blocked;
    count_retry = 1'b0;
    retry_next  = {1'b0, c.retx.retry_count} + 4'd1;

    o_retx           = c.retx;
    o_deadline       = c.retx.rto_deadline;
    o_link           = 1'b0;
    o_link_list      = LINK_BUCKET;
    o_expiry         = 1'b0;
    o_range          = 1'b0;
    o_range_data     = '0;
    o_range_data.qp  = i_qp;
    o_range_data.path_known = 1'b1;
    o_range_data.path_idx   = c.path.path_idx;
    o_hi_add         = 1'b0;
    o_hi_offset      = '0;
    o_retry_exceeded = 1'b0;

    // Age of the scheduler's last new-data job
    epsn_off    = min9(c.retx.peer_epsn_offset, outstanding);
    young_count = i_job_young ? min9(9'(c.sched.last_job_npkts), outstanding) : '0;
    old_end     = outstanding - young_count;

    // Oldest loss run: up to the lowest PSN the bitmap showed, else everything
    if (c.retx.hole_length == '1) begin
      hole_end = outstanding;
    end else begin
      hole_end = min9(epsn_off + 9'(c.retx.hole_length), outstanding);
    end
    resend_end     = min9(old_end, hole_end);

    // After an unanswered expiry only the packet at the peer's ePSN is
    // resent, so a dead path is not flooded while its retries run out.
    resend_cap     = epsn_off + 9'd1;
    go_back_end    = outstanding;
    if (c.retx.retry_count != '0) begin
      go_back_end = min9(outstanding, resend_cap);
    end
    all_young      = (old_end == '0);

    // The first expiry after an advancing ACK leaves out what SACK recovery
    // has resent since, which lies below the mark.
    from_mark      = (c.retx.retry_count == '0) && !c.cfg.gbn && (c.retx.mark_offset > epsn_off);
    resend_start   = from_mark ? c.retx.mark_offset : epsn_off;

    if (!c.retx.on_wheel) begin
      // Stale link: nothing to do
    end else if (!live) begin
      o_retx.on_wheel = 1'b0;
    end else if ((outstanding == '0) && !blocked && !c.retx.rnr_wait) begin
      // Nothing left to time, due or not
      o_retx.on_wheel = 1'b0;
    end else if (!i_due) begin
      o_link = 1'b1;
    end else if (c.retx.rnr_wait) begin
      o_retx.rnr_wait = 1'b0;
      if (c.retx.peer_epsn_offset != outstanding) begin
        o_range = 1'b1;
        o_range_data.go_back = 1'b1;
        o_range_data.psn_lo  = i_resend_lo;
        o_range_data.psn_hi  = i_next_m1;
      end
      o_deadline = i_now_rto;
      o_link     = 1'b1;
    end else if ((i_paused && (c.retx.retry_count != c.cfg.retry_limit)) || i_quiesce) begin
      // Paused priority: the QP waits on its paused list, unchanged, and takes
      // this expiry at XON. The migrating expiry goes on, and its resend waits
      // in the scheduler like any other. Under quiesce every expiry waits.
      o_link      = 1'b1;
      o_link_list = LINK_PAUSED;
    end else if (i_aside_held && (c.retx.retry_count != c.cfg.retry_limit)) begin
      // A resend of the QP that the scheduler set aside under a pause is
      // still waiting to go. It stands in for this expiry, so nothing is
      // sent twice and no retry is counted for a resend still held back.
      o_link     = 1'b1;
      o_deadline = i_deadline_rto;
    end else begin
      o_expiry   = 1'b1;
      o_link     = 1'b1;
      o_deadline = i_deadline_rto;
      if (outstanding == '0) begin
        // Credit probe, a retry only while the last one is unanswered. The
        // deadline restarts here, so the fifth expiry of a blocked QP still
        // comes within four RTOs of its first unanswered probe.
        o_range = 1'b1;
        o_range_data.probe  = 1'b1;
        o_range_data.psn_lo = c.sched.next_psn;
        o_range_data.psn_hi = c.sched.next_psn;
        o_deadline = i_now_rto;
        count_retry = c.retx.probe_pending;
        o_retx.probe_pending = 1'b1;
      end else if ((epsn_off == outstanding) || ((epsn_off >= old_end) && !all_young)) begin
        // Everything that could be lost has arrived, ackPSN behind: ask for a
        // fresh ACK
        o_range = 1'b1;
        o_range_data.probe  = 1'b1;
        o_range_data.psn_lo = c.sched.next_psn;
        o_range_data.psn_hi = c.sched.next_psn;
        count_retry = 1'b1;
        o_retx.probe_pending = 1'b1;
      end else if (all_young) begin
        // Everything still to be received is young: the deadline moves
        // to an RTO after that job, not a whole RTO on, so a send into a
        // dying path soon after an ACK does not delay the retries by an RTO.
        o_expiry   = 1'b0;
        o_deadline = i_young_deadline;
      end else begin
        count_retry = 1'b1;
        if ((c.retx.retry_count != '0) && (resend_end > resend_cap)) begin
          resend_end = resend_cap;
        end
        o_range = 1'b1;
        o_range_data.psn_lo = from_mark ? i_mark_lo : i_resend_lo;
        o_hi_add = 1'b1;
        if (from_mark && (resend_start >= resend_end)) begin
          // SACK has resent all of it: a probe asks for a fresh ACK
          o_hi_add = 1'b0;
          o_range_data.probe  = 1'b1;
          o_range_data.psn_lo = c.sched.next_psn;
          o_range_data.psn_hi = c.sched.next_psn;
          o_retx.probe_pending = 1'b1;
        end else if (c.cfg.gbn) begin
          o_range_data.go_back = 1'b1;
          o_hi_offset = go_back_end;
          o_retx.mark_offset = outstanding;
        end else begin
          o_hi_offset = resend_end;
          if (resend_end > c.retx.mark_offset) begin
            o_retx.mark_offset = resend_end;
          end
        end
      end
      if (count_retry) begin
        o_retx.retry_count = retry_next[2:0];
      end
      if (count_retry && (retry_next > {1'b0, c.cfg.retry_limit})) begin
        // Migration: the acknowledged PSN alone, or a probe, held until
        // the new path is written. The first ACK on the new path resends
        // the rest through catch_up.
        o_retx.retry_count = '0;
        o_retry_exceeded   = 1'b1;
        o_range            = 1'b1;
        o_hi_add           = 1'b0;
        o_range_data.path_known = 1'b0;
        o_range_data.urgent     = 1'b1;
        if (outstanding != '0) begin
          o_range_data.probe   = 1'b0;
          o_range_data.go_back = 1'b1;
          o_range_data.psn_lo  = c.retx.acked_psn;
          o_range_data.psn_hi  = c.retx.acked_psn;
          o_retx.probe_pending    = 1'b0;
          o_retx.mark_offset      = outstanding;
          o_retx.peer_epsn_offset = '0;
          o_retx.hole_length      = '1;
          o_retx.catch_up         = (outstanding != 9'd1);
        end
      end
    end

    // A full range queue: the visit waits on the wait list, unchanged, for
    // as long as the queue stays full, so a retry is only counted with its
    // resend. The queue drains but only fills while an operation runs, so
    // room seen here is still there at the push.
    if (o_range && !o_retry_exceeded && !i_range_room) begin
      o_retx      = c.retx;
      o_deadline  = c.retx.rto_deadline;
      o_expiry    = 1'b0;
      o_range     = 1'b0;
      o_hi_add    = 1'b0;
      o_link_list = LINK_WAIT;
    end
  end

endmodule
