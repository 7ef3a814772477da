// In-flight tracker. Every started WR holds one entry of a 2,048-entry table
// (first PSN, next pointer, flags), linked per QP from the head and tail kept
// in the context; free entries form a stack threaded through the same next
// pointers. One sequencer serves appends, frees, loss ranges and flushes one
// at a time, and pops at most one WR per context lock, so a long free or flush
// is re-queued until the QP has nothing left to pop. A flush first pops the
// started WRs and then completes the posted WRs that never started, from
// sq_done up to the doorbell's sq_pi. A loss range becomes pieces of at most
// one WR and PIECE_PKTS packets; an urgent range (a migration resend) goes
// ahead of ordinary ones, stops an ordinary walk after its current piece and
// leaves through an output register of its own.
module tsh_inflight
  import tsh_pkg::*;
(
  input  logic          i_clk,
  input  logic          i_rst_n,

  output logic          o_ctx_req_valid,
  input  logic          i_ctx_req_ready,
  output ctx_req_t      o_ctx_req,
  input  logic          i_ctx_rsp_valid,
  input  ctx_t          i_ctx_rsp_data,
  output logic          o_ctx_wr_valid,
  input  logic          i_ctx_wr_ready,
  output ctx_wr_t       o_ctx_wr,

  input  logic          i_append_valid,
  output logic          o_append_ready,
  input  append_req_t   i_append,

  input  logic          i_free_valid,
  output logic          o_free_ready,
  input  free_req_t     i_free,

  input  logic          i_range_valid,
  output logic          o_range_ready,
  input  loss_range_t   i_range,

  output logic          o_piece_valid,
  input  logic          i_piece_ready,
  output retx_piece_t   o_piece,

  output logic          o_send_cmpl_valid,
  input  logic          i_send_cmpl_ready,
  output send_cmpl_t    o_send_cmpl,

  input  logic          i_flush_valid,
  output logic          o_flush_ready,
  input  err_req_t      i_flush,

  output cnt_vec_t      o_cnt
);

  localparam int COUNT_W = IF_W + 1;
  localparam int OUT_DEPTH = 4;
  localparam int LOCK_CYCLES = 8;
  localparam logic [3:0] FLAG_IMM = 4'b0001;
  localparam int PIECE_PKTS = 4;

  typedef logic [IF_W-1:0] entry_idx_t;
  typedef logic [COUNT_W-1:0] count_t;

  typedef struct packed {
    logic [PSN_W-1:0] psn;
    entry_idx_t next;
    logic [3:0] flags;
  } entry_t;

  typedef enum logic [2:0] {
    OP_APPEND,
    OP_FREE,
    OP_FLUSH,
    OP_RANGE
  } op_e;

  typedef enum logic [4:0] {
    S_SWEEP,
    S_IDLE,
    S_REQ,
    S_RSP,
    S_APP_LINK,
    S_APP_WRITE,
    S_FREE_HEAD,
    S_FREE_NEXT,
    S_FREE_CMP,
    S_FREE_POP,
    S_CTX_WR,
    S_RNG_CURSOR,
    S_RNG_READ,
    S_RNG_HAVE,
    S_RNG_END,
    S_RNG_CMP,
    S_RNG_CAP,
    S_RNG_EMIT,
    S_RNG_LOCK,
    S_RNG_LOCK_RSP,
    S_FLUSH_SQ
  } state_e;

  // Sequencer
  state_e state_r;
  state_e state_nxt;
  op_e op_r;

  // Request being served
  logic [QP_W-1:0] qp_r;
  logic [PSN_W-1:0] psn_r;
  logic [PSN_W-1:0] psn_hi_end_r;
  logic imm_r;
  status_e status_r;
  logic has_idx_r;
  logic [SQ_IDX_W-1:0] fail_idx_r;
  logic go_back_r;
  logic urgent_r;
  logic path_known_r;
  logic [PATH_W-1:0] path_idx_r;
  logic flush_first_r;
  logic flush_more_r;
  logic lock_r;

  // Context fields of the served QP
  ctx_inflight_t inf_r;
  ctx_inflight_t inf_new_r;
  logic [PSN_W-1:0] next_psn_r;
  logic [PSN_W-1:0] wr_psn_r;
  logic wr_active_r;
  logic [PSN_W-1:0] acked_r;
  logic [SQ_IDX_W-1:0] sq_pi_r;
  logic [SQ_IDX_W-1:0] sq_next_done;
  ctx_mask_t wr_mask_r;

  // Free stack
  entry_idx_t free_head_r;
  entry_idx_t free_next_r;
  count_t free_count_r;
  count_t listed_count_r;
  entry_idx_t sweep_r;

  // Table walk
  entry_t head_entry_r;
  logic [PSN_W-1:0] end_psn_r;
  logic end_valid_r;
  logic pop_r;
  entry_idx_t walk_r;
  logic [SQ_IDX_W-1:0] walk_idx_r;
  entry_t walk_entry_r;
  logic walk_open_r;
  logic walk_skip_r;
  logic walk_stop_r;
  logic [PSN_W-1:0] piece_start_r;
  logic [PSN_W-1:0] piece_end_r;
  logic [PSN_W-1:0] piece_cap_r;
  logic capped_r;

  // Rest of an ordinary range whose walk gave way to an urgent one
  logic resume_valid_r;
  logic [QP_W-1:0] resume_qp_r;
  logic [PSN_W-1:0] resume_psn_r;
  logic [PSN_W-1:0] resume_hi_end_r;
  logic [PATH_W-1:0] resume_path_r;
  logic emit_ok;
  logic emit_more;
  logic urgent_waiting;
  logic walk_yield;

  // Table RAM
  logic ram_en;
  logic ram_we;
  entry_idx_t ram_addr;
  entry_t ram_wdata;
  entry_t ram_rdata;

  // Queues
  // A re-queued flush carries its status and whether its error CQE is still due
  typedef struct packed {
    logic [QP_W-1:0] qp;
    logic [PSN_W-1:0] acked_psn;
    logic flush;
    logic flush_first;
    status_e status;
    logic has_idx;
    logic [SQ_IDX_W-1:0] fail_idx;
  } requeue_t;

  logic requeue_push;
  logic requeue_push_ready;
  requeue_t requeue_push_data;
  logic requeue_valid;
  logic requeue_pop;
  requeue_t requeue_head;
  logic [$clog2(OUT_DEPTH+1)-1:0] requeue_count;

  logic cmpl_push;
  logic cmpl_push_ready;
  send_cmpl_t cmpl_push_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] cmpl_count;

  logic piece_push;
  logic piece_push_ready;
  retx_piece_t piece_push_data;
  logic [$clog2(OUT_DEPTH+1)-1:0] piece_count;
  logic piece_fifo_valid;
  logic piece_fifo_ready;
  retx_piece_t piece_fifo_data;
  logic piece_room;
  logic urgent_push;
  logic urgent_piece_valid_r;
  retx_piece_t urgent_piece_r;

  // Request selection
  logic start_flush;
  logic start_requeue;
  logic start_append;
  logic start_free;
  logic start_range;
  logic start_urgent;
  logic start_resume;
  logic can_pop_ops;
  logic ctx_wr_fire;
  logic rsp_reset;
  logic rsp_skip;
  logic fresh_pending;
  logic fresh_turn_r;
  logic unstarted;

  assign can_pop_ops = cmpl_push_ready && requeue_push_ready;

  // New requests alternate with re-queued steps, so a long flush does not
  // hold off appends and frees of other QPs.
  assign fresh_pending = (i_append_valid && (free_count_r != '0) && requeue_push_ready)
                      || (i_free_valid && can_pop_ops)
                      || (i_range_valid && piece_push_ready);

  // An urgent range goes first, and ordinary ranges wait for a parked rest.
  assign urgent_waiting = i_range_valid && i_range.urgent;

  always_comb begin
    start_flush = 1'b0;
    start_urgent = 1'b0;
    start_requeue = 1'b0;
    start_append = 1'b0;
    start_free = 1'b0;
    start_resume = 1'b0;
    start_range = 1'b0;
    if (state_r == S_IDLE) begin
      if (i_flush_valid && can_pop_ops) begin
        start_flush = 1'b1;
      end else if (urgent_waiting && !urgent_piece_valid_r) begin
        start_urgent = 1'b1;
      end else if (requeue_valid && cmpl_push_ready && !(fresh_turn_r && fresh_pending)) begin
        start_requeue = 1'b1;
      end else if (i_append_valid && (free_count_r != '0) && requeue_push_ready) begin
        start_append = 1'b1;
      end else if (i_free_valid && can_pop_ops) begin
        start_free = 1'b1;
      end else if (resume_valid_r && piece_push_ready) begin
        start_resume = 1'b1;
      end else if (i_range_valid && !i_range.urgent && !resume_valid_r && piece_push_ready) begin
        start_range = 1'b1;
      end
    end
  end

  assign o_append_ready = start_append;
  assign o_free_ready = start_free;
  assign o_range_ready = start_range || start_urgent;
  assign requeue_pop = start_requeue;
  assign rsp_reset = (i_ctx_rsp_data.db.state == QPS_RESET);

  // Appends and frees of a QP in ERROR are dropped and left to its flush,
  // which completes every index up to sq_pi in order.
  assign rsp_skip = rsp_reset
                 || ((i_ctx_rsp_data.db.state == QPS_ERROR) && (op_r == OP_APPEND || op_r == OP_FREE));
  assign unstarted = (state_r == S_FLUSH_SQ) && (inf_r.sq_done != sq_pi_r);

  // More to flush after this pop: compared as sq_done + 1 against sq_pi, so
  // the sum is formed from registers and not on the context response.
  assign sq_next_done = inf_r.sq_done + SQ_IDX_W'(1);
  assign ctx_wr_fire = o_ctx_wr_valid && i_ctx_wr_ready;

  // Table port: one access a cycle, chosen by the state
  always_comb begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    case (state_r)
      S_SWEEP: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = sweep_r;
        ram_wdata.next = sweep_r + entry_idx_t'(1);
      end
      S_IDLE: begin
        ram_en = start_append;
        ram_addr = free_head_r;
      end
      S_RSP: begin
        if (i_ctx_rsp_valid && !rsp_skip && i_ctx_rsp_data.inflight.nonempty) begin
          case (op_r)
            OP_APPEND: begin
              ram_en = 1'b1;
              ram_addr = i_ctx_rsp_data.inflight.tail;
            end
            OP_RANGE: begin
              ram_en = 1'b1;
              ram_addr = (!go_back_r && i_ctx_rsp_data.inflight.cursor_valid)
                       ? i_ctx_rsp_data.inflight.cursor : i_ctx_rsp_data.inflight.head;
            end
            default: begin
              ram_en = 1'b1;
              ram_addr = i_ctx_rsp_data.inflight.head;
            end
          endcase
        end
      end
      S_APP_LINK: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = inf_r.tail;
        ram_wdata = ram_rdata;
        ram_wdata.next = free_head_r;
      end
      S_APP_WRITE: begin
        ram_en = 1'b1;
        ram_we = 1'b1;
        ram_addr = free_head_r;
        ram_wdata.psn = psn_r;
        ram_wdata.next = '0;
        ram_wdata.flags = imm_r ? FLAG_IMM : '0;
      end
      S_FREE_HEAD: begin
        ram_en = (op_r == OP_FREE) && (inf_r.head != inf_r.tail);
        ram_addr = ram_rdata.next;
      end
      S_FREE_POP: begin
        ram_en = pop_r;
        ram_we = 1'b1;
        ram_addr = inf_r.head;
        ram_wdata = head_entry_r;
        ram_wdata.next = free_head_r;
      end
      S_RNG_READ: begin
        ram_en = 1'b1;
        ram_addr = walk_r;
      end
      S_RNG_HAVE: begin
        ram_en = (walk_r != inf_r.tail);
        ram_addr = ram_rdata.next;
      end
      default: begin
      end
    endcase
  end

  tsh_ram_sp #(
    .WIDTH($bits(entry_t)),
    .DEPTH(INFLIGHT_DEPTH)
  ) u_table (
    .i_clk(i_clk),
    .i_en(ram_en && i_rst_n),
    .i_we(ram_we),
    .i_addr(ram_addr),
    .i_wdata(ram_wdata),
    .o_rdata(ram_rdata)
  );

  // Next state
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_SWEEP: begin
        if (sweep_r == entry_idx_t'(INFLIGHT_DEPTH - 1)) begin
          state_nxt = S_IDLE;
        end
      end
      S_IDLE: begin
        if (start_flush || start_requeue || start_append || start_free || start_resume) begin
          state_nxt = S_REQ;
        end else if (start_range || start_urgent) begin
          state_nxt = i_range.probe ? S_IDLE : S_REQ;
        end
      end
      S_REQ: begin
        if (o_ctx_req_valid && i_ctx_req_ready) begin
          state_nxt = S_RSP;
        end
      end
      S_RSP: begin
        if (i_ctx_rsp_valid) begin
          if (rsp_skip) begin
            state_nxt = (op_r == OP_RANGE) ? S_IDLE : S_CTX_WR;
          end else if (!i_ctx_rsp_data.inflight.nonempty) begin
            state_nxt = (op_r == OP_APPEND) ? S_APP_WRITE
                      : (op_r == OP_RANGE) ? S_IDLE
                      : (op_r == OP_FLUSH) ? S_FLUSH_SQ : S_CTX_WR;
          end else begin
            case (op_r)
              OP_APPEND: state_nxt = S_APP_LINK;
              OP_RANGE: begin
                state_nxt = (!go_back_r && i_ctx_rsp_data.inflight.cursor_valid)
                          ? S_RNG_CURSOR : S_RNG_HAVE;
              end
              default: state_nxt = S_FREE_HEAD;
            endcase
          end
        end
      end
      S_APP_LINK: state_nxt = S_APP_WRITE;
      S_APP_WRITE: state_nxt = S_CTX_WR;
      S_FREE_HEAD: begin
        if (op_r == OP_FLUSH) begin
          state_nxt = S_FREE_POP;
        end else if (inf_r.head != inf_r.tail) begin
          state_nxt = S_FREE_NEXT;
        end else begin
          state_nxt = S_FREE_CMP;
        end
      end
      S_FREE_NEXT: state_nxt = S_FREE_CMP;
      S_FREE_CMP: state_nxt = S_FREE_POP;
      S_FREE_POP: state_nxt = S_CTX_WR;
      S_FLUSH_SQ: state_nxt = S_CTX_WR;
      S_CTX_WR: begin
        if (i_ctx_wr_ready) begin
          state_nxt = S_IDLE;
        end
      end
      S_RNG_CURSOR: begin
        state_nxt = psn_lt(psn_r, ram_rdata.psn) ? S_RNG_READ : S_RNG_HAVE;
      end
      S_RNG_READ: state_nxt = S_RNG_HAVE;
      S_RNG_HAVE: state_nxt = (walk_r != inf_r.tail) ? S_RNG_END : S_RNG_CMP;
      S_RNG_END: state_nxt = S_RNG_CMP;
      S_RNG_CMP: state_nxt = S_RNG_CAP;
      S_RNG_CAP: state_nxt = S_RNG_EMIT;
      S_RNG_EMIT: begin
        if (walk_yield) begin
          state_nxt = S_RNG_LOCK;
        end else if (emit_ok) begin
          state_nxt = capped_r ? S_RNG_CMP : walk_stop_r ? S_RNG_LOCK : S_RNG_READ;
        end
      end
      S_RNG_LOCK: begin
        if (i_ctx_req_ready) begin
          state_nxt = S_RNG_LOCK_RSP;
        end
      end
      S_RNG_LOCK_RSP: begin
        if (i_ctx_rsp_valid) begin
          state_nxt = S_CTX_WR;
        end
      end
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_SWEEP;
      sweep_r <= '0;
      free_head_r <= '0;
      free_count_r <= count_t'(INFLIGHT_DEPTH);
      listed_count_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == S_SWEEP) begin
        sweep_r <= sweep_r + entry_idx_t'(1);
      end
      if (state_r == S_APP_WRITE) begin
        free_head_r <= free_next_r;
        free_count_r <= free_count_r - count_t'(1);
        listed_count_r <= listed_count_r + count_t'(1);
      end
      if (state_r == S_FREE_POP && pop_r) begin
        free_head_r <= inf_r.head;
        free_count_r <= free_count_r + count_t'(1);
        listed_count_r <= listed_count_r - count_t'(1);
      end
    end
  end

  // Request capture and per-operation datapath
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r <= OP_APPEND;
      flush_first_r <= 1'b0;
      lock_r <= 1'b0;
      fresh_turn_r <= 1'b0;
    end else begin
      if (start_requeue) begin
        fresh_turn_r <= 1'b1;
      end else if (start_append || start_free || start_range || start_resume) begin
        fresh_turn_r <= 1'b0;
      end
      if (start_flush) begin
        op_r <= OP_FLUSH;
        flush_first_r <= 1'b1;
        lock_r <= 1'b1;
      end else if (start_requeue) begin
        op_r <= requeue_head.flush ? OP_FLUSH : OP_FREE;
        flush_first_r <= requeue_head.flush_first;
        lock_r <= 1'b1;
      end else if (start_free) begin
        op_r <= OP_FREE;
        lock_r <= 1'b1;
      end else if (start_append) begin
        op_r <= OP_APPEND;
        lock_r <= 1'b1;
      end else if (start_range || start_urgent || start_resume) begin
        op_r <= OP_RANGE;
        lock_r <= 1'b0;
      end else if (state_r == S_RNG_EMIT && state_nxt == S_RNG_LOCK) begin
        lock_r <= 1'b1;
      end
      if ((state_r == S_FREE_POP && pop_r && op_r == OP_FLUSH) || unstarted) begin
        flush_first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start_flush) begin
      qp_r <= i_flush.qp;
      status_r <= i_flush.status;
      has_idx_r <= i_flush.has_idx;
      fail_idx_r <= i_flush.sq_idx;
    end
    if (start_requeue) begin
      qp_r <= requeue_head.qp;
      psn_r <= requeue_head.acked_psn;
      status_r <= requeue_head.flush ? requeue_head.status : ST_OK;
      has_idx_r <= requeue_head.has_idx;
      fail_idx_r <= requeue_head.fail_idx;
    end
    if (start_free) begin
      qp_r <= i_free.qp;
      psn_r <= i_free.acked_psn;
      status_r <= ST_OK;
    end
    if (start_append) begin
      qp_r <= i_append.qp;
      psn_r <= i_append.psn;
      imm_r <= i_append.imm;
    end
    if (start_range || start_urgent) begin
      qp_r <= i_range.qp;
      psn_r <= i_range.psn_lo;
      psn_hi_end_r <= i_range.psn_hi + PSN_W'(1);
      go_back_r <= i_range.go_back;
      urgent_r <= i_range.urgent;
      path_known_r <= i_range.path_known;
      path_idx_r <= i_range.path_idx;
    end
    if (start_resume) begin
      qp_r <= resume_qp_r;
      psn_r <= resume_psn_r;
      psn_hi_end_r <= resume_hi_end_r;
      go_back_r <= 1'b0;
      urgent_r <= 1'b0;
      path_known_r <= 1'b1;
      path_idx_r <= resume_path_r;
    end

    // Free stack successor, read in the cycle after the append was taken
    if (state_r == S_REQ && op_r == OP_APPEND) begin
      free_next_r <= ram_rdata.next;
    end

    // Locked context
    if ((state_r == S_RSP || state_r == S_RNG_LOCK_RSP) && i_ctx_rsp_valid) begin
      inf_r <= i_ctx_rsp_data.inflight;
      inf_new_r <= i_ctx_rsp_data.inflight;
      next_psn_r <= i_ctx_rsp_data.sched.next_psn;
      wr_psn_r <= i_ctx_rsp_data.sched.wr_psn;
      wr_active_r <= i_ctx_rsp_data.sched.wr_active;
      acked_r <= i_ctx_rsp_data.retx.acked_psn;
      sq_pi_r <= i_ctx_rsp_data.db.sq_pi;
      pop_r <= 1'b0;
      if (rsp_reset) begin
        wr_mask_r <= '0;
      end else if (state_r == S_RNG_LOCK_RSP) begin
        wr_mask_r <= CTX_MASK_INFLIGHT;
        inf_new_r.cursor <= walk_r;
        inf_new_r.cursor_idx <= walk_idx_r;
        inf_new_r.cursor_valid <= 1'b1;
      end else begin
        wr_mask_r <= '0;
      end
      if (state_r == S_RSP) begin
        if (!path_known_r) begin
          path_idx_r <= i_ctx_rsp_data.path.path_idx;
        end
        walk_r <= i_ctx_rsp_data.inflight.head;
        walk_idx_r <= i_ctx_rsp_data.inflight.sq_done;
        if (!go_back_r && i_ctx_rsp_data.inflight.cursor_valid) begin
          walk_r <= i_ctx_rsp_data.inflight.cursor;
          walk_idx_r <= i_ctx_rsp_data.inflight.cursor_idx;
        end
      end
    end

    // Append: link at the tail
    if (state_r == S_APP_WRITE) begin
      wr_mask_r <= CTX_MASK_INFLIGHT;
      inf_new_r.tail <= free_head_r;
      inf_new_r.nonempty <= 1'b1;
      if (!inf_r.nonempty) begin
        inf_new_r.head <= free_head_r;
        inf_new_r.cursor_valid <= 1'b0;
      end
    end

    // Free and flush: end of the head WR
    if (state_r == S_FREE_HEAD) begin
      head_entry_r <= ram_rdata;
      if (wr_active_r) begin
        end_psn_r <= wr_psn_r;
        end_valid_r <= (wr_psn_r != ram_rdata.psn);
      end else begin
        end_psn_r <= next_psn_r;
        end_valid_r <= 1'b1;
      end
    end
    if (state_r == S_FREE_NEXT) begin
      end_psn_r <= ram_rdata.psn;
      end_valid_r <= 1'b1;
    end
    if (state_r == S_FREE_HEAD && op_r == OP_FLUSH) begin
      pop_r <= 1'b1;
    end
    if (state_r == S_FREE_CMP) begin
      pop_r <= end_valid_r && !psn_lt(psn_r, end_psn_r);
    end
    if (state_r == S_FREE_POP && pop_r) begin
      flush_more_r <= (inf_r.head != inf_r.tail) || (sq_next_done != sq_pi_r);
      wr_mask_r <= CTX_MASK_INFLIGHT;
      inf_new_r.head <= head_entry_r.next;
      inf_new_r.nonempty <= (inf_r.head != inf_r.tail);
      inf_new_r.sq_done <= inf_r.sq_done + SQ_IDX_W'(1);
      if (inf_r.head == inf_r.tail) begin
        inf_new_r.cursor_valid <= 1'b0;
      end else if (inf_r.cursor_valid && inf_r.cursor == inf_r.head) begin
        inf_new_r.cursor <= head_entry_r.next;
        inf_new_r.cursor_idx <= inf_r.sq_done + SQ_IDX_W'(1);
      end
    end

    // Flush: posted WRs that never started, one per lock
    if (state_r == S_FLUSH_SQ) begin
      pop_r <= unstarted;
      flush_more_r <= (sq_next_done != sq_pi_r);
      if (unstarted) begin
        wr_mask_r <= CTX_MASK_INFLIGHT;
        inf_new_r.sq_done <= inf_r.sq_done + SQ_IDX_W'(1);
      end
    end

    // Range walk
    if (state_r == S_RNG_CURSOR && psn_lt(psn_r, ram_rdata.psn)) begin
      walk_r <= inf_r.head;
      walk_idx_r <= inf_r.sq_done;
    end
    if (state_r == S_RNG_HAVE) begin
      walk_entry_r <= ram_rdata;
      walk_open_r <= (walk_r == inf_r.tail);
    end
    if (state_r == S_RNG_END) begin
      end_psn_r <= ram_rdata.psn;
    end
    if (state_r == S_RNG_CMP) begin
      walk_skip_r <= !walk_open_r && !psn_lt(psn_r, end_psn_r);
      walk_stop_r <= walk_open_r || !psn_lt(end_psn_r, psn_hi_end_r);
      piece_start_r <= psn_lt(psn_r, walk_entry_r.psn) ? walk_entry_r.psn : psn_r;
      piece_end_r <= (walk_open_r || !psn_lt(end_psn_r, psn_hi_end_r)) ? psn_hi_end_r : end_psn_r;
      piece_cap_r <= psn_lt(psn_r, walk_entry_r.psn) ? walk_entry_r.psn + PSN_W'(PIECE_PKTS)
                                                      : psn_r + PSN_W'(PIECE_PKTS);
    end

    // Cut at PIECE_PKTS, and walk on inside the WR from the cut
    if (state_r == S_RNG_CAP) begin
      capped_r <= !walk_skip_r && psn_lt(piece_cap_r, piece_end_r);
      if (!walk_skip_r && psn_lt(piece_cap_r, piece_end_r)) begin
        piece_end_r <= piece_cap_r;
      end
    end
    if (state_r == S_RNG_EMIT && state_nxt == S_RNG_CMP) begin
      psn_r <= piece_end_r;
    end
    if (state_r == S_RNG_EMIT && state_nxt == S_RNG_READ) begin
      walk_r <= walk_entry_r.next;
      walk_idx_r <= walk_idx_r + SQ_IDX_W'(1);
    end
  end

  // Context port
  // A flush waits for completion space before each further lock.
  assign o_ctx_req_valid = ((state_r == S_REQ) && (op_r != OP_FLUSH || cmpl_push_ready))
                        || (state_r == S_RNG_LOCK);
  assign o_ctx_req.qp = qp_r;
  assign o_ctx_req.lock = lock_r;

  assign o_ctx_wr_valid = (state_r == S_CTX_WR);
  always_comb begin
    o_ctx_wr.qp = qp_r;
    o_ctx_wr.mask = wr_mask_r;
    o_ctx_wr.data = '0;
    o_ctx_wr.data.inflight = inf_new_r;
  end

  // Re-queued frees, completions and pieces
  assign requeue_push = ctx_wr_fire && (op_r == OP_FREE) && pop_r && inf_new_r.nonempty
                     || ctx_wr_fire && (op_r == OP_FLUSH) && pop_r && flush_more_r
                     || (state_r == S_APP_WRITE) && psn_lt(psn_r, acked_r);
  assign requeue_push_data.qp = qp_r;
  assign requeue_push_data.acked_psn = (op_r == OP_APPEND) ? acked_r : psn_r;
  assign requeue_push_data.flush = (op_r == OP_FLUSH);
  assign requeue_push_data.flush_first = flush_first_r;
  assign requeue_push_data.status = status_r;
  assign requeue_push_data.has_idx = has_idx_r;
  assign requeue_push_data.fail_idx = fail_idx_r;

  tsh_fifo #(
    .WIDTH($bits(requeue_t)),
    .DEPTH(OUT_DEPTH)
  ) u_requeue (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(requeue_push),
    .o_push_ready(requeue_push_ready),
    .i_push_data(requeue_push_data),
    .o_pop_valid(requeue_valid),
    .i_pop_ready(requeue_pop),
    .o_pop_data(requeue_head),
    .o_count(requeue_count)
  );

  // The WQE of an unstarted WR was never read, so its immediate flag is unknown.
  // Its CQE says WRITE_SENT, and firmware tells the WR by the CQE's SQ index.
  assign cmpl_push = ((state_r == S_FREE_POP) && pop_r) || unstarted;
  assign cmpl_push_data.qp = qp_r;
  assign cmpl_push_data.sq_idx = inf_r.sq_done;
  assign cmpl_push_data.imm = unstarted ? 1'b0 : head_entry_r.flags[0];
  // A flush that names the failing WR gives the error status to exactly that
  // WR; one that does not gives it to the first WR it completes.
  always_comb begin
    cmpl_push_data.status = status_r;
    if (op_r == OP_FLUSH) begin
      if (has_idx_r ? (inf_r.sq_done != fail_idx_r) : !flush_first_r) begin
        cmpl_push_data.status = ST_FLUSHED;
      end
    end
  end

  tsh_fifo #(
    .WIDTH($bits(send_cmpl_t)),
    .DEPTH(OUT_DEPTH)
  ) u_cmpl (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(cmpl_push),
    .o_push_ready(cmpl_push_ready),
    .i_push_data(cmpl_push_data),
    .o_pop_valid(o_send_cmpl_valid),
    .i_pop_ready(i_send_cmpl_ready),
    .o_pop_data(o_send_cmpl),
    .o_count(cmpl_count)
  );

  // Piece emit. An ordinary walk gives way to a waiting urgent range after its
  // current piece, or before it when the piece queue is full, and parks the
  // rest of its range; the cursor is written back as at the end of a walk.
  assign piece_room = urgent_r ? !urgent_piece_valid_r : piece_push_ready;
  assign emit_ok = walk_skip_r || !psn_lt(piece_start_r, piece_end_r) || piece_room;
  assign emit_more = capped_r || !walk_stop_r;
  assign walk_yield = (state_r == S_RNG_EMIT) && !urgent_r && urgent_waiting && (!emit_ok || emit_more);

  always_comb begin
    piece_push = 1'b0;
    urgent_push = 1'b0;
    piece_push_data = '0;
    if ((start_range || start_urgent) && i_range.probe) begin
      piece_push = !i_range.urgent;
      urgent_push = i_range.urgent;
      piece_push_data.qp = i_range.qp;
      piece_push_data.probe = 1'b1;
      piece_push_data.urgent = i_range.urgent;
      piece_push_data.path_idx = i_range.path_idx;
      piece_push_data.psn = i_range.psn_lo;
      piece_push_data.npkts = 16'd1;
    end else if (state_r == S_RNG_EMIT && !walk_skip_r && psn_lt(piece_start_r, piece_end_r)) begin
      piece_push = !urgent_r && piece_push_ready;
      urgent_push = urgent_r && !urgent_piece_valid_r;
      piece_push_data.qp = qp_r;
      piece_push_data.urgent = urgent_r;
      piece_push_data.path_idx = path_idx_r;
      piece_push_data.sq_idx = walk_idx_r;
      piece_push_data.wr_psn = walk_entry_r.psn;
      piece_push_data.psn = piece_start_r;
      piece_push_data.npkts = 16'(piece_end_r - piece_start_r);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resume_valid_r <= 1'b0;
    end else if (walk_yield) begin
      resume_valid_r <= 1'b1;
    end else if (start_resume) begin
      resume_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (walk_yield) begin
      resume_qp_r <= qp_r;
      resume_psn_r <= emit_ok ? piece_end_r : piece_start_r;
      resume_hi_end_r <= psn_hi_end_r;
      resume_path_r <= path_idx_r;
    end
  end

  // Urgent pieces are offered ahead of the piece queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      urgent_piece_valid_r <= 1'b0;
    end else if (urgent_push) begin
      urgent_piece_valid_r <= 1'b1;
    end else if (i_piece_ready) begin
      urgent_piece_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (urgent_push) begin
      urgent_piece_r <= piece_push_data;
    end
  end

  assign o_piece_valid = urgent_piece_valid_r || piece_fifo_valid;
  assign o_piece = urgent_piece_valid_r ? urgent_piece_r : piece_fifo_data;
  assign piece_fifo_ready = i_piece_ready && !urgent_piece_valid_r;

  tsh_fifo #(
    .WIDTH($bits(retx_piece_t)),
    .DEPTH(OUT_DEPTH)
  ) u_piece (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_push_valid(piece_push),
    .o_push_ready(piece_push_ready),
    .i_push_data(piece_push_data),
    .o_pop_valid(piece_fifo_valid),
    .i_pop_ready(piece_fifo_ready),
    .o_pop_data(piece_fifo_data),
    .o_count(piece_count)
  );

  // A flush is taken at once and continues through the re-queue
  assign o_flush_ready = start_flush;

  assign o_cnt = '0;

  // Lock age
  logic [3:0] lock_age_r;
  logic lock_held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_held_r <= 1'b0;
      lock_age_r <= '0;
    end else begin
      if (i_ctx_rsp_valid && lock_r) begin
        lock_held_r <= 1'b1;
        lock_age_r <= '0;
      end else if (ctx_wr_fire) begin
        lock_held_r <= 1'b0;
      end else if (lock_held_r) begin
        lock_age_r <= lock_age_r + 4'd1;
      end
    end
  end

`ifndef SYNTHESIS
  // Shadow ownership of every entry, for the list checks below
  logic [INFLIGHT_DEPTH-1:0] listed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      listed_r <= '0;
    end else begin
      if (state_r == S_APP_WRITE) begin
        listed_r[free_head_r] <= 1'b1;
      end
      if (state_r == S_FREE_POP && pop_r) begin
        listed_r[inf_r.head] <= 1'b0;
      end
    end
  end

  a_alloc_unlisted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_APP_WRITE) |-> !listed_r[free_head_r]);

  a_pop_listed : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == S_FREE_POP && pop_r) |-> listed_r[inf_r.head]);

  a_listed_total : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r != S_SWEEP) |-> ($countones(listed_r) == int'(listed_count_r)));
`endif

  a_entry_total : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(free_count_r) + int'(listed_count_r) == INFLIGHT_DEPTH));

  // The write-back is presented within LOCK_CYCLES of the response; the wait
  // for the cache to take it is the cache's own.
  a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (lock_held_r && !o_ctx_wr_valid) |-> (lock_age_r < 4'(LOCK_CYCLES)));

  a_one_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({start_flush, start_urgent, start_requeue, start_append, start_free, start_resume, start_range}));

  a_piece_cut : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (piece_push || urgent_push) |-> (piece_push_data.npkts != '0) && (piece_push_data.npkts <= 16'(PIECE_PKTS)));

  a_urgent_one_source : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    urgent_push |-> !urgent_piece_valid_r && !piece_push);

  a_urgent_piece_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (urgent_piece_valid_r && !i_piece_ready) |=> (urgent_piece_valid_r && $stable(urgent_piece_r)));

  a_resume_one : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    walk_yield |-> !resume_valid_r);

  a_ready_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_append_ready || o_free_ready || o_range_ready) |-> (state_r == S_IDLE));

  a_req_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ctx_req_valid && !i_ctx_req_ready) |=> (o_ctx_req_valid && $stable(o_ctx_req)));

  a_queue_counts : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(requeue_count) <= OUT_DEPTH) && (int'(cmpl_count) <= OUT_DEPTH)
    && (int'(piece_count) <= OUT_DEPTH));

endmodule
