// Completion unit's operations and their effect on a locked context
package tsh_cmpl_pkg;
  import tsh_pkg::*;

  localparam int ENTRY_W = CQE_BYTES * 8;

  typedef enum logic [2:0] {
    OP_EVENT,
    OP_SEND,
    OP_FLUSH,
    OP_FAIL,
    OP_DONE
  } op_e;

  // CQE layout, little-endian byte fields
  function automatic logic [ENTRY_W-1:0] cqe_entry(
      input logic [31:0] imm, input logic [31:0] length, input logic [15:0] sq_idx,
      input logic [QP_W-1:0] qp, input cqe_opcode_e opcode, input status_e status,
      input logic [PSN_W-1:0] psn);
    logic [ENTRY_W-1:0] entry;
    entry = '0;
    entry[31:0] = imm;
    entry[63:32] = length;
    entry[79:64] = sq_idx;
    entry[95:80] = 16'(qp);
    entry[103:96] = opcode;
    entry[111:104] = status;
    entry[151:128] = psn;
    return entry;
  endfunction

  typedef struct packed {
    ctx_t              ctx;
    logic              cqe;
    logic [CQ_W-1:0]   cqe_cq;
    logic [ENTRY_W-1:0] cqe_entry;
    logic              ackpsn;
    logic              fail;
    logic              done;
  } result_t;

  // A QP in the done queue and the count of CQEs formed up to its last one
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [15:0]     formed;
  } done_t;

  // One operation on a locked context: the context as it stands after the
  // earlier operations of the run, and what the operation releases
  function automatic result_t apply_op(input ctx_t ctx, input op_e op, input resp_event_t ev,
                                       input send_cmpl_t work, input logic [QP_W-1:0] qp);
    result_t r;
    logic    err_cqe_due;
    r           = '0;
    r.ctx       = ctx;
    r.cqe_cq    = ctx.cfg.recv_cq;
    err_cqe_due = 1'b0;

    // The responder's flush event is the QP's last event, so the flush is not
    // done before it passes, to avoid an event that outlives a reset. It can
    // pass as an event or, charged with a failing write, as a fail. The
    // responder emits it only after a gap fill's release walk has ended, so we
    // form the QP-error CQE here and never from our own copy of the flush, even
    // when the QP's later events are discarded.
    if (((op == OP_EVENT) || (op == OP_FAIL)) && (ev.kind == EV_QP_ERROR)) begin
      r.ctx.cmpl.resp_flushed = 1'b1;
      err_cqe_due             = 1'b1;
    end

    case (op)
      OP_EVENT: begin
        // Completions and progress of a QP whose write failed are discarded,
        // to avoid a completion after the failure
        if (!ctx.cmpl.place_failed) begin
          case (ev.kind)
            EV_PROGRESS: begin
              r.ctx.cmpl.ack_psn = ev.psn;
              r.ackpsn = 1'b1;
            end
            EV_RECV_CQE: begin
              r.cqe = 1'b1;
              r.cqe_entry = cqe_entry(
                ev.imm, ev.msg_length, 16'd0, ev.qp, CQE_WRITE_IMM_RECV, ST_OK, ev.psn
              );
            end
            default: ;
          endcase
        end
      end
      OP_FAIL: begin
        // One NAK and one error request are owed for the first failure only
        if (!ctx.cmpl.place_failed) begin
          r.ctx.cmpl.place_failed = 1'b1;
          r.fail = 1'b1;
        end
      end
      OP_SEND: begin
        r.cqe = 1'b1;
        r.cqe_cq = ctx.cfg.send_cq;
        r.cqe_entry = cqe_entry(
          32'd0,
          32'd0,
          work.sq_idx,
          work.qp,
          work.imm ? CQE_WRITE_IMM_SENT : CQE_WRITE_SENT,
          work.status,
          '0
        );
      end
      OP_DONE: begin
        if (ctx.cmpl.flush_queued) begin
          r.ctx.cmpl.flush_done = 1'b1;
        end
      end
      default: ;
    endcase

    // One QP-error CQE per QP
    if (err_cqe_due && ctx.db.err_cqe_reserved && !ctx.cmpl.err_cqe_used) begin
      r.cqe = 1'b1;
      r.cqe_cq = ctx.cfg.recv_cq;
      r.cqe_entry = cqe_entry(32'd0, 32'd0, 16'd0, qp, CQE_QP_ERROR, ev.status, '0);
      r.ctx.cmpl.err_cqe_used = 1'b1;
    end

    // The QP's last completion is formed once the error CQE is out, the
    // responder's flush event has passed, and every posted WR, started or not,
    // has its send completion. The QP then waits in the done queue for the
    // write responses.
    if ((ctx.db.state == QPS_ERROR) && r.ctx.cmpl.resp_flushed
        && (r.ctx.cmpl.err_cqe_used || !ctx.db.err_cqe_reserved)
        && !ctx.inflight.nonempty && (ctx.inflight.sq_done == ctx.db.sq_pi)
        && !ctx.cmpl.flush_queued) begin
      r.ctx.cmpl.flush_queued = 1'b1;
      r.done = 1'b1;
    end
    return r;
  endfunction

endpackage
