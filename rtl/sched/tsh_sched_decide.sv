// Decision of the scheduler's op in hand. From the captured context, the job
// pipeline's sizing and the head slot's read-ahead chain it forms the
// write-back, the job, the fetch, the list the QP goes to and the order to the
// chain, all in the cycle after the last stage. It also keeps the fetch result
// that its op decides on. Two flags mark where the pause of the QP's priority
// and the room for a read-ahead change the write-back, so that the write-back
// can be decided a cycle earlier without them.
module tsh_sched_decide
  import tsh_pkg::*;
  import tsh_sched_pkg::*;
(
  input  logic                i_clk,
  input  op_e                 i_op,
  input  logic [QP_W-1:0]     i_qp,
  input  sched_cap_t          i_cap,
  input  sched_job_t          i_job,
  input  chain_t              i_chain,
  input  logic [NUM_PRIO-1:0] i_xoff,
  input  logic                i_start_fetched,
  input  fetch_done_t         i_fetched,
  input  retx_entry_t         i_piece,
  input  retx_ready_t         i_retx_head,
  input  logic                i_fetch_free,
  input  logic                i_ahead_room,
  input  logic                i_fetch_waiting,
  input  logic                i_aside_go,
  input  logic                i_line_quiet,
  output decision_t           o_dec
);

  localparam logic [11:0] RECENT_TICKS = 12'd16;

  fetch_done_t fetched_r;

  always_ff @(posedge i_clk) begin
    if (i_start_fetched) begin
      fetched_r <= i_fetched;
    end
  end

  // Context flags the decision tests most
  logic c_rts;
  logic c_has_work;
  ctx_sched_t c_sched;
  logic [1:0] list_now;
  logic dec_paused;

  assign c_rts = i_cap.rts;
  assign c_has_work = i_cap.has_work;
  assign c_sched = i_cap.sched;
  assign list_now = c_sched.list;
  assign dec_paused = i_xoff[i_cap.prio];

  // A paced QP that did not just run its own pick goes to the paced queue,
  // but only with every PSN acknowledged. The round of the ready list that a
  // QP waits otherwise gives the partner time to complete a write-with-
  // immediate before the QP's next packets arrive.
  push_e ready_push;

  assign ready_push = (i_cap.paced && i_cap.idle) ? PUSH_PACED : PUSH_READY;

  // Chain and deficit after a job
  logic in_flight;
  logic last_in_flight;
  logic [SQ_IDX_W-1:0] ring_left;
  logic [SQ_IDX_W-1:0] expected_idx;
  logic issue_room;
  logic can_issue;
  logic [AHEAD_W-1:0] ahead_slack;
  logic [SQ_IDX_W-1:0] posted_beyond;
  logic [AHEAD_W-1:0] ahead_count;

  assign in_flight = (i_chain.issued != i_chain.landed);
  assign last_in_flight = (i_chain.issued - i_chain.landed == AHEAD_W'(1));
  assign ring_left = i_cap.sq_pi - c_sched.sq_ci;
  assign expected_idx = c_sched.sq_ci + (i_chain.done ? '0 : SQ_IDX_W'(i_chain.landed) + SQ_IDX_W'(1));

  // A read-ahead is one burst that fills the chain to three WQEs behind the
  // head slot as it stands before the job. It stops at sq_pi and at the end of
  // the ring or its page, and holds one WQE while a QP waits on the fetch
  // queue, so that QPs without a slot get theirs before others read deeper.
  assign ahead_slack = AHEAD_W'(AHEAD_MAX) - i_chain.issued;
  assign posted_beyond = ring_left - SQ_IDX_W'(i_chain.issued) - SQ_IDX_W'(1);

  always_comb begin
    ahead_count = i_job.burst_room;
    if (posted_beyond < SQ_IDX_W'(ahead_count)) begin
      ahead_count = AHEAD_W'(posted_beyond);
    end
    if (ahead_slack < ahead_count) begin
      ahead_count = ahead_slack;
    end
    if (i_fetch_waiting && ahead_count != '0) begin
      ahead_count = AHEAD_W'(1);
    end
  end

  assign issue_room = !i_cap.paced && !i_chain.releasing
                   && (ring_left > SQ_IDX_W'(i_chain.issued) + SQ_IDX_W'(1))
                   && (ahead_count != '0);
  assign can_issue = i_fetch_free && i_ahead_room && issue_room;

  // The retransmit manager counts the PSNs of the last job as young. Jobs of
  // one turn follow each other within a few ticks, so a job that goes on with
  // the turn adds its packets to the count. Otherwise an expiry right after
  // a turn of two jobs would resend the first one.
  logic [8:0] npkts_sum;
  logic [7:0] recent_npkts;

  assign npkts_sum = {1'b0, c_sched.last_job_npkts} + {1'b0, i_job.npkts};
  assign recent_npkts = (i_chain.turn_open && i_cap.elapsed < RECENT_TICKS && !npkts_sum[8])
                      ? npkts_sum[7:0] : i_job.npkts;

  // Decision
  ctx_mask_t dec_mask;
  ctx_sched_t dec_sched;
  push_e dec_push;
  logic dec_push_head;
  logic dec_job;
  tx_job_t dec_job_data;
  logic dec_append;
  logic dec_arm;
  logic dec_slot_free;
  logic [SLOT_W-1:0] dec_slot_free_slot;
  logic dec_fetch;
  fetch_req_t dec_fetch_data;
  logic dec_retx_pop;
  logic dec_retx_aside;
  logic dec_retx_advance;
  logic dec_pending_push;
  logic dec_give_back;
  logic dec_deficit_clear;
  logic dec_deficit_write;
  budget_t dec_deficit;
  chain_cmd_t dec_chain;
  logic dec_pausable;
  logic dec_slot_on_issue;
  logic dec_credit_wait;

  always_comb begin
    dec_mask = '0;
    dec_sched = c_sched;
    dec_push = PUSH_NONE;
    dec_push_head = 1'b0;
    dec_job = 1'b0;
    dec_credit_wait = i_cap.ext.credit_wait;
    dec_append = 1'b0;
    dec_arm = 1'b0;
    dec_slot_free = 1'b0;
    dec_slot_free_slot = c_sched.slot;
    dec_fetch = 1'b0;
    dec_fetch_data.qp = i_qp;
    dec_fetch_data.addr = i_job.addr;
    dec_fetch_data.sq_idx = c_sched.sq_ci;
    dec_fetch_data.retx = 1'b0;
    dec_fetch_data.urgent = 1'b0;
    dec_fetch_data.ahead = 1'b0;
    dec_fetch_data.count_m1 = '0;
    dec_retx_pop = 1'b0;
    dec_retx_aside = 1'b0;
    dec_retx_advance = 1'b0;
    dec_pending_push = 1'b0;
    dec_give_back = 1'b0;
    dec_deficit_clear = 1'b0;
    dec_deficit_write = 1'b0;
    dec_deficit = i_cap.deficit;
    dec_chain = '0;
    dec_pausable = 1'b0;
    dec_slot_on_issue = 1'b0;

    // Job fields
    dec_job_data.qp = i_qp;
    dec_job_data.retx = (i_op == OP_RETX);
    dec_job_data.probe = 1'b0;
    dec_job_data.psn = i_job.start;
    dec_job_data.npkts = i_job.npkts;
    dec_job_data.wr_first = (i_job.sent == '0);
    dec_job_data.wr_opcode = i_job.wqe.opcode;
    dec_job_data.local_addr = i_job.local_addr;
    dec_job_data.remote_addr = i_job.remote_addr;
    dec_job_data.rkey = i_job.wqe.rkey;
    dec_job_data.imm = i_job.wqe.imm;
    dec_job_data.msg_length = i_job.wqe.length;
    dec_job_data.bytes_left = i_job.bytes_left;
    dec_job_data.sq_idx = (i_op == OP_RETX) ? i_retx_head.piece.sq_idx : c_sched.sq_ci;
    dec_job_data.mtu = i_cap.mtu;
    dec_job_data.ipv6 = i_cap.ipv6;
    dec_job_data.prio = i_cap.prio;
    dec_job_data.path_idx = i_cap.path_idx;
    dec_job_data.route = i_cap.route;
    dec_job_data.sport = i_cap.sport;
    dec_job_data.dest_qp = i_cap.dest_qp;

    case (i_op)
      OP_WAKE: begin
        // A QP that left RTS while parked or blocked returns its slots here
        if (!c_rts && list_now == LIST_NONE && c_sched.slot_valid) begin
          dec_mask = CTX_MASK_SCHED;
          dec_sched.wr_active = 1'b0;
          dec_give_back = 1'b1;
        end else if (c_rts && list_now == LIST_NONE && c_has_work) begin
          dec_mask = CTX_MASK_SCHED;
          // A QP with nothing outstanding starts from a bucket of one full
          // packet, so a stamp that the 12-bit time has wrapped past cannot
          // hand it a burst.
          if (i_cap.idle) begin
            dec_sched.tokens = i_job.need;
            dec_sched.token_time = i_cap.now;
            dec_sched.last_job_npkts = '0;
          end
          if (c_sched.slot_valid) begin
            dec_sched.list = LIST_READY;
            dec_push = ready_push;
            dec_chain.release_clear = 1'b1;
          end else begin
            dec_sched.list = LIST_FETCH;
            dec_push = PUSH_FETCH;
          end
        end
      end

      OP_FLUSH: begin
        if (list_now != LIST_NONE || c_sched.slot_valid) begin
          dec_mask = CTX_MASK_SCHED;
          dec_sched.list = LIST_NONE;
          dec_give_back = 1'b1;
          dec_deficit_clear = 1'b1;
        end
      end

      OP_FETCHED: begin
        dec_slot_free_slot = fetched_r.slot;
        if (fetched_r.ahead) begin
          // A read-ahead landing belongs to the chain behind the head slot.
          // It is linked even while the chain is marked for release, and only
          // the last landing frees the chain. A wake can cancel the release
          // at any landing, and a landing freed before it would leave a gap
          // that every later landing misses, so the QP would wait for good.
          if (fetched_r.status == ST_OK && c_rts && c_sched.slot_valid
              && !(i_chain.releasing && last_in_flight) && fetched_r.sq_idx == expected_idx) begin
            if (i_chain.done) begin
              dec_chain.land_head = 1'b1;
              dec_mask = CTX_MASK_SCHED;
              dec_sched.slot = fetched_r.slot;
              dec_sched.list = LIST_READY;
              dec_push = ready_push;
              dec_push_head = i_chain.turn_open && (ready_push == PUSH_READY);
            end else begin
              dec_chain.link = 1'b1;
            end
          end else begin
            dec_slot_free = (fetched_r.status == ST_OK);
            dec_chain.land_drop = c_sched.slot_valid && in_flight;
            if (c_sched.slot_valid && last_in_flight && (!c_rts || i_chain.releasing)) begin
              dec_mask = CTX_MASK_SCHED;
              dec_chain.free_chain = 1'b1;
              dec_sched.slot_valid = 1'b0;
              if (!c_rts) begin
                dec_sched.list = LIST_NONE;
                dec_deficit_clear = 1'b1;
              end
            end
          end
        end else if (fetched_r.status == ST_OK && c_rts && list_now == LIST_FETCH && !c_sched.slot_valid
                     && fetched_r.sq_idx == c_sched.sq_ci) begin
          dec_mask = CTX_MASK_SCHED;
          dec_sched.slot_valid = 1'b1;
          dec_sched.slot = fetched_r.slot;
          dec_sched.list = LIST_READY;
          dec_push = ready_push;
          dec_chain.init = 1'b1;
        end else begin
          dec_slot_free = (fetched_r.status == ST_OK);
          if (list_now == LIST_FETCH && !c_sched.slot_valid) begin
            dec_mask = CTX_MASK_SCHED;
            dec_sched.list = LIST_NONE;
          end
        end
      end

      // A QP whose wheel slot came round arrives here with the wheel's list code
      OP_FETCH: begin
        if (list_now == LIST_FETCH || list_now == LIST_WHEEL) begin
          dec_mask = CTX_MASK_SCHED;
          if (!c_rts) begin
            dec_sched.list = LIST_NONE;
            dec_sched.wr_active = 1'b0;
            dec_give_back = 1'b1;
            dec_deficit_clear = 1'b1;
          end else if (c_sched.slot_valid) begin
            dec_sched.list = LIST_READY;
            dec_push = ready_push;
            dec_chain.release_clear = 1'b1;
          end else if (c_has_work) begin
            dec_sched.list = LIST_FETCH;
            dec_fetch = 1'b1;
          end else begin
            dec_sched.list = LIST_NONE;
          end
        end
      end

      // A piece from before the QP's last migration is dropped, because the
      // migration resends everything from the acknowledged PSN.
      OP_PIECE: begin
        if (c_rts && (i_piece.path_idx == i_cap.path_idx)) begin
          dec_fetch = 1'b1;
          dec_fetch_data.sq_idx = i_piece.sq_idx;
          dec_fetch_data.retx = 1'b1;
          dec_fetch_data.urgent = i_piece.urgent;
          dec_pending_push = 1'b1;
        end
      end

      OP_RETX: begin
        dec_slot_free_slot = i_retx_head.slot;
        dec_pausable = !i_retx_head.piece.probe && c_rts && !i_job.retx_done
                    && (i_retx_head.piece.path_idx == i_cap.path_idx);
        if (i_retx_head.piece.probe) begin
          dec_job_data.probe = 1'b1;
          dec_job_data.retx = 1'b0;
          dec_job_data.psn = c_sched.next_psn;
          dec_job_data.npkts = 8'd1;
          dec_job_data.wr_first = 1'b0;
          dec_job_data.bytes_left = '0;
          dec_job_data.msg_length = '0;
          dec_job_data.sq_idx = '0;
          if (!c_rts) begin
            dec_retx_pop = 1'b1;
          end else if (!dec_paused) begin
            dec_job = 1'b1;
            dec_retx_pop = 1'b1;
          end else if (i_aside_go) begin
            dec_retx_pop = 1'b1;
            dec_retx_aside = 1'b1;
          end
        end else if (!c_rts || i_job.retx_done || (i_retx_head.piece.path_idx != i_cap.path_idx)) begin
          dec_retx_pop = 1'b1;
          dec_slot_free = 1'b1;
        end else if (!dec_paused) begin
          dec_job = 1'b1;
          dec_mask = CTX_MASK_SCHED;
          dec_deficit_write = 1'b1;
          dec_deficit = i_job.deficit_charged;
          if (i_cap.paced) begin
            dec_sched.tokens = i_job.tokens_charged;
          end
          if (i_job.fits) begin
            dec_retx_pop = 1'b1;
            dec_slot_free = 1'b1;
          end else begin
            dec_retx_advance = 1'b1;
          end
        end else if (i_aside_go) begin
          // Paused with another resend behind it: set aside without its
          // slot, so a paused priority holds up no other
          dec_retx_pop = 1'b1;
          dec_slot_free = 1'b1;
          dec_retx_aside = 1'b1;
        end
      end

      OP_PICK: begin
        if (list_now == LIST_READY) begin
          dec_mask = CTX_MASK_SCHED;
          dec_pausable = c_rts && c_sched.slot_valid;
          if (!c_rts || !c_sched.slot_valid) begin
            dec_sched.list = LIST_NONE;
            dec_sched.wr_active = 1'b0;
            dec_give_back = c_sched.slot_valid;
            dec_deficit_clear = 1'b1;
          end else if (dec_paused) begin
            // A paused QP reads one WQE ahead, so that at XON its turn goes on
            // into the next WR without a read. It does so only while no job has
            // been sent for a while, because the slot stays held for as long as
            // the pause lasts and a priority that is sending reads ahead into
            // the same share.
            dec_sched.list = LIST_READY;
            dec_push = PUSH_READY;
            dec_fetch = can_issue && i_line_quiet && (i_chain.issued == '0);
            dec_fetch_data.sq_idx = c_sched.sq_ci + SQ_IDX_W'(1);
            dec_fetch_data.ahead = 1'b1;
            dec_chain.issue = can_issue && i_line_quiet && (i_chain.issued == '0);
            dec_chain.issue_count = AHEAD_W'(1);
          end else if (!i_job.window_ok || (i_job.wqe.opcode == WR_WRITE_IMM && !i_cap.credit_ok)) begin
            // A blocked QP gives its WQE slots back, so blocked QPs cannot hold
            // every slot. sq_ci, wr_active, wr_psn and next_psn keep its place
            // in the WR, and the wake sends it to the fetch queue to read the
            // same WQE again.
            dec_sched.list = LIST_NONE;
            dec_give_back = 1'b1;
            dec_arm = i_job.window_ok && i_cap.idle;
            dec_credit_wait = (i_job.wqe.opcode == WR_WRITE_IMM) && !i_cap.credit_ok;
          end else if (i_cap.paced && i_job.tokens_short) begin
            // A parked QP gives its WQE slot back like a blocked one. A slot
            // held on the wheel could be the last one that a waiting fetch
            // needs, while the fetch blocks the wake queue that would return
            // it. Parking keeps token_time at the last job, so the refill is
            // rounded once per job. Only a stamp that the 12-bit elapsed time
            // could outrun is moved, and then the retransmit manager must
            // count the last job as old.
            dec_sched.list = LIST_WHEEL;
            dec_give_back = 1'b1;
            dec_push = PUSH_WHEEL;
            if (i_job.park_fold) begin
              dec_sched.tokens = i_job.balance;
              dec_sched.token_time = i_cap.now;
              dec_sched.last_job_npkts = '0;
            end
          end else if (i_job.deficit_short) begin
            dec_deficit_write = 1'b1;
            dec_deficit = i_job.budget;
            dec_sched.list = LIST_READY;
            dec_push = PUSH_READY;
            dec_chain.turn_valid = 1'b1;
          end else begin
            dec_job = 1'b1;
            dec_arm = i_cap.idle;
            dec_credit_wait = 1'b0;
            dec_sched.next_psn = c_sched.next_psn + PSN_W'(i_job.npkts);
            dec_sched.token_time = i_cap.now;
            dec_sched.last_job_npkts = recent_npkts;
            if (i_cap.paced) begin
              dec_sched.tokens = i_job.tokens_left;
            end
            dec_deficit_write = 1'b1;
            dec_deficit = i_job.deficit_kept;
            if (!c_sched.wr_active) begin
              dec_append = 1'b1;
              dec_sched.wr_active = 1'b1;
              dec_sched.wr_psn = c_sched.next_psn;
              if (i_job.wqe.opcode == WR_WRITE_IMM) begin
                dec_sched.imm_started = c_sched.imm_started + RQ_CNT_W'(1);
              end
            end

            // Read ahead while the QP keeps its slot
            dec_fetch_data.sq_idx = c_sched.sq_ci + SQ_IDX_W'(i_chain.issued) + SQ_IDX_W'(1);
            dec_fetch_data.ahead = 1'b1;
            dec_fetch_data.count_m1 = ahead_count - AHEAD_W'(1);
            dec_chain.issue_count = ahead_count;

            if (i_job.fits && !i_job.more_work) begin
              dec_sched.wr_active = 1'b0;
              dec_sched.sq_ci = i_job.sq_ci_inc;
              dec_sched.list = LIST_NONE;
              dec_give_back = 1'b1;
              dec_deficit_write = 1'b0;
              dec_deficit_clear = 1'b1;
            end else if (i_job.park_after) begin
              if (i_job.fits) begin
                dec_sched.wr_active = 1'b0;
                dec_sched.sq_ci = i_job.sq_ci_inc;
              end
              dec_sched.list = LIST_WHEEL;
              dec_give_back = 1'b1;
              dec_push = PUSH_WHEEL;
            end else if (i_job.fits) begin
              dec_sched.wr_active = 1'b0;
              dec_sched.sq_ci = i_job.sq_ci_inc;
              dec_fetch = can_issue;
              dec_chain.issue = can_issue;
              dec_chain.turn_valid = 1'b1;
              dec_chain.turn_open = i_job.turn_goes_on;
              if (i_chain.landed != '0) begin
                dec_chain.promote = 1'b1;
                dec_sched.slot = i_chain.next;
                dec_sched.list = LIST_READY;
                dec_push = PUSH_READY;
                dec_push_head = i_job.turn_goes_on;
              end else if (in_flight || can_issue) begin
                // The QP waits off the lists until its next WQE lands
                dec_chain.wait_done = 1'b1;
                dec_slot_on_issue = !in_flight;
                dec_sched.list = LIST_FETCH;
              end else begin
                dec_chain.turn_valid = 1'b0;
                dec_chain.free_chain = 1'b1;
                dec_sched.slot_valid = 1'b0;
                dec_sched.list = LIST_FETCH;
                dec_push = PUSH_FETCH;
              end
            end else begin
              dec_fetch = can_issue;
              dec_chain.issue = can_issue;
              dec_chain.turn_valid = 1'b1;
              dec_chain.turn_open = i_job.turn_goes_on;
              dec_sched.list = LIST_READY;
              dec_push = PUSH_READY;
              dec_push_head = i_job.turn_goes_on;
            end
          end
        end
      end

      default: begin
      end
    endcase

    // Slots given back: the whole chain at once, or, with a read-ahead still
    // in flight, a release that the last landing carries out
    if (dec_give_back && c_sched.slot_valid) begin
      if (in_flight) begin
        dec_chain.release_set = 1'b1;
        dec_chain.turn_valid = 1'b1;
        dec_chain.turn_open = 1'b0;
      end else begin
        dec_chain.free_chain = 1'b1;
        dec_sched.slot_valid = 1'b0;
      end
    end
    dec_chain.free_extra = dec_slot_free;
    dec_chain.extra = dec_slot_free_slot;
  end

  // Deficit: bits 17:16 and the valid flag in the context, the rest in the RAM
  logic [DEFICIT_W-1:0] biased;

  assign biased = DEFICIT_W'(dec_deficit + budget_t'(DEFICIT_BIAS));

  always_comb begin
    o_dec.mask = dec_mask;
    o_dec.sched = dec_sched;
    o_dec.ext = i_cap.ext;
    o_dec.deficit_write = dec_deficit_write;
    o_dec.deficit_lo = biased[DEFICIT_W-DEFICIT_HI_W-1:0];
    if (dec_deficit_clear) begin
      o_dec.ext.deficit_valid = 1'b0;
      o_dec.ext.deficit_hi = '0;
    end else if (dec_deficit_write) begin
      o_dec.ext.deficit_valid = 1'b1;
      o_dec.ext.deficit_hi = biased[DEFICIT_W-1:DEFICIT_W-DEFICIT_HI_W];
    end
    o_dec.ext.credit_wait = dec_credit_wait;
    o_dec.push = dec_push;
    o_dec.push_head = dec_push_head;
    o_dec.job = dec_job;
    o_dec.job_data = dec_job_data;
    o_dec.append = dec_append;
    o_dec.arm = dec_arm;
    o_dec.fetch = dec_fetch;
    o_dec.fetch_data = dec_fetch_data;
    o_dec.retx_pop = dec_retx_pop;
    o_dec.retx_aside = dec_retx_aside;
    o_dec.retx_advance = dec_retx_advance;
    o_dec.pending_push = dec_pending_push;
    o_dec.paused = dec_paused;
    o_dec.landed = fetched_r.slot;
    o_dec.chain = dec_chain;
    o_dec.pausable = dec_pausable;
    o_dec.slot_on_issue = dec_slot_on_issue;
  end

endmodule
