// RTO wheel of the retransmit manager. 256 buckets of 1 us hold singly linked
// lists of QPs in a 1,024-entry link RAM, and a link that points to its own QP
// ends a list. Eight paused lists (one per priority) and a wait list for
// visits that found the range queue full are FIFOs in the same link RAM, with
// head and tail registers. The manager takes a due bucket or a paused list
// whole and the wait list one QP at a time, then reads one link per visit,
// while linking runs here beside its next operation. A linked bit per QP
// drops a second link of a QP whose old link is still threaded, which
// happens when a QP is reset and opened again before its link is reached,
// or gets an RNR NAK while linked. Such a QP is kept as an orphan and
// offered for a visit once a microsecond until the walk reaches its old link.
module tsh_retx_wheel
  import tsh_pkg::*;
#(
  parameter int BUCKETS = 256,
  parameter int BUCKET_W = 8
) (
  input  logic                  i_clk,
  input  logic                  i_rst_n,
  input  logic [DEADLINE_W-1:0] i_now_us,
  input  logic [NUM_PRIO-1:0]   i_xoff,

  output logic                  o_clearing,
  output logic                  o_idle,
  output logic                  o_bucket_due,
  output logic                  o_paused_ready,
  output logic                  o_wait_valid,
  output logic [DEADLINE_W-1:0] o_visit_us,
  input  logic                  i_walk_bucket,
  input  logic                  i_walk_paused,
  input  logic                  i_walk_wait,
  input  logic                  i_walk_next,
  output logic                  o_has_cur,
  output logic [QP_W-1:0]       o_cur,
  input  logic                  i_visit_done,

  input  logic                  i_link_valid,
  output logic                  o_link_ready,
  input  logic [QP_W-1:0]       i_link_qp,
  input  retx_link_e            i_link_list,
  input  logic [2:0]            i_link_prio,
  input  logic [BUCKET_W-1:0]   i_link_bucket,

  output logic                  o_orphan_valid,
  output logic [QP_W-1:0]       o_orphan_qp,
  input  logic                  i_take_orphan
);

  localparam int HEAD_W = QP_W + 1;
  localparam int PRIO_W = $clog2(NUM_PRIO);

  typedef logic [DEADLINE_W-1:0] us_t;

  typedef enum logic [3:0] {
    W_IDLE,
    W_CLEAR,
    W_BUCKET_READ,
    W_BUCKET_DATA,
    W_WAIT_READ,
    W_WAIT_DATA,
    W_NEXT_READ,
    W_NEXT_DATA,
    W_LINK_READ,
    W_LINK_DATA,
    W_LINK_NEXT,
    W_LINK_HEAD,
    W_LIST_TAIL,
    W_LIST_END
  } wheel_state_e;

  // a is at or after b in serial order
  function automatic logic serial_ge(input us_t a, input us_t b);
    us_t diff;
    diff = a - b;
    return !diff[DEADLINE_W-1];
  endfunction

  wheel_state_e        state_r;
  wheel_state_e        state_nxt;
  logic [BUCKET_W-1:0] clear_idx_r;
  logic                started_r;
  us_t                 visit_us_r;
  logic [BUCKET_W-1:0] walk_bucket_r;
  logic                has_cur_r;
  logic [QP_W-1:0]     cur_r;
  logic [QP_W-1:0]     next_r;
  logic                last_r;
  logic                single_r;
  logic [QP_W-1:0]     link_qp_r;
  logic [BUCKET_W-1:0] link_bucket_r;
  logic [HEAD_W-1:0]   link_head_r;
  logic                link_wait_r;
  logic [PRIO_W-1:0]   link_prio_r;
  logic                link_to_valid;
  logic [QP_W-1:0]     link_to_tail;
  logic                take_link;
  logic                take_link_bucket;
  logic                link_threaded;
  logic [NUM_QP-1:0]   linked_r;

  // Lists
  logic [NUM_PRIO-1:0]            paused_valid_r;
  logic [NUM_PRIO-1:0][QP_W-1:0]  paused_head_r;
  logic [NUM_PRIO-1:0][QP_W-1:0]  paused_tail_r;
  logic                           wait_valid_r;
  logic [QP_W-1:0]                wait_head_r;
  logic [QP_W-1:0]                wait_tail_r;
  logic [NUM_PRIO-1:0]            paused_ready;
  logic [PRIO_W-1:0]              paused_pick;

  logic                head_en;
  logic                head_we;
  logic [BUCKET_W-1:0] head_addr;
  logic [HEAD_W-1:0]   head_wdata;
  logic [HEAD_W-1:0]   head_rdata;
  logic                next_en;
  logic                next_we;
  logic [QP_W-1:0]     next_addr;
  logic [QP_W-1:0]     next_wdata;
  logic [QP_W-1:0]     next_rdata;

  // Wheel position: the next bucket to detach
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r  <= 1'b0;
      visit_us_r <= '0;
    end else if (!started_r) begin
      started_r  <= 1'b1;
      visit_us_r <= i_now_us;
    end else if (i_walk_bucket) begin
      visit_us_r <= visit_us_r + us_t'(1);
    end
  end

  // A paused list is ready once its priority is no longer paused
  always_comb begin
    paused_ready = paused_valid_r & ~i_xoff;
    paused_pick  = '0;
    for (int p = NUM_PRIO - 1; p >= 0; p--) begin
      if (paused_ready[p]) begin
        paused_pick = PRIO_W'(p);
      end
    end
  end

  assign o_bucket_due     = started_r && serial_ge(i_now_us, visit_us_r);
  assign o_paused_ready   = (paused_ready != '0);
  assign o_wait_valid     = wait_valid_r;
  assign o_visit_us       = visit_us_r;
  assign o_clearing       = (state_r == W_CLEAR);
  assign o_idle           = (state_r == W_IDLE);
  assign o_link_ready     = (state_r == W_IDLE);
  assign link_threaded    = linked_r[i_link_qp];
  assign take_link        = i_link_valid && (state_r == W_IDLE) && !link_threaded;
  assign take_link_bucket = take_link && (i_link_list == LINK_BUCKET);
  assign link_to_valid    = link_wait_r ? wait_valid_r : paused_valid_r[link_prio_r];
  assign link_to_tail     = link_wait_r ? wait_tail_r : paused_tail_r[link_prio_r];
  assign o_has_cur        = has_cur_r;
  assign o_cur            = cur_r;

  // Sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      W_IDLE: begin
        if (take_link_bucket) begin
          state_nxt = W_LINK_READ;
        end else if (take_link) begin
          state_nxt = W_LIST_TAIL;
        end else if (i_walk_bucket) begin
          state_nxt = W_BUCKET_READ;
        end else if (i_walk_wait) begin
          state_nxt = W_WAIT_READ;
        end else if (i_walk_next) begin
          state_nxt = W_NEXT_READ;
        end
      end
      W_CLEAR: begin
        if (clear_idx_r == BUCKET_W'(BUCKETS - 1)) begin
          state_nxt = W_IDLE;
        end
      end
      W_BUCKET_READ: state_nxt = W_BUCKET_DATA;
      W_BUCKET_DATA: state_nxt = W_IDLE;
      W_WAIT_READ:   state_nxt = W_WAIT_DATA;
      W_WAIT_DATA:   state_nxt = W_IDLE;
      W_NEXT_READ:   state_nxt = W_NEXT_DATA;
      W_NEXT_DATA:   state_nxt = W_IDLE;
      W_LINK_READ:   state_nxt = W_LINK_DATA;
      W_LINK_DATA:   state_nxt = W_LINK_NEXT;
      W_LINK_NEXT:   state_nxt = W_LINK_HEAD;
      W_LINK_HEAD:   state_nxt = W_IDLE;
      W_LIST_TAIL:   state_nxt = W_LIST_END;
      W_LIST_END:    state_nxt = W_IDLE;
      default:       state_nxt = W_IDLE;
    endcase
  end

  // The bucket heads are not reset, so they are cleared once after reset
  // before the wheel is used.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= W_CLEAR;
      clear_idx_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == W_CLEAR) begin
        clear_idx_r <= clear_idx_r + 1'b1;
      end
    end
  end

  // RAM ports
  always_comb begin
    head_en    = 1'b0;
    head_we    = 1'b0;
    head_addr  = link_bucket_r;
    head_wdata = '0;
    next_en    = 1'b0;
    next_we    = 1'b0;
    next_addr  = cur_r;
    next_wdata = '0;
    case (state_r)
      W_CLEAR: begin
        head_en   = 1'b1;
        head_we   = 1'b1;
        head_addr = clear_idx_r;
      end
      W_LINK_READ: begin
        head_en = 1'b1;
      end
      W_LINK_NEXT: begin
        next_en    = 1'b1;
        next_we    = 1'b1;
        next_addr  = link_qp_r;
        next_wdata = link_head_r[QP_W] ? link_head_r[QP_W-1:0] : link_qp_r;
      end
      W_LINK_HEAD: begin
        head_en    = 1'b1;
        head_we    = 1'b1;
        head_wdata = {1'b1, link_qp_r};
      end
      W_LIST_TAIL: begin
        next_en    = link_to_valid;
        next_we    = 1'b1;
        next_addr  = link_to_tail;
        next_wdata = link_qp_r;
      end
      W_LIST_END: begin
        next_en    = 1'b1;
        next_we    = 1'b1;
        next_addr  = link_qp_r;
        next_wdata = link_qp_r;
      end
      W_BUCKET_READ: begin
        head_en   = 1'b1;
        head_addr = walk_bucket_r;
      end
      W_BUCKET_DATA: begin
        head_en   = 1'b1;
        head_we   = 1'b1;
        head_addr = walk_bucket_r;
      end
      W_WAIT_READ: begin
        next_en   = 1'b1;
        next_addr = wait_head_r;
      end
      W_NEXT_READ: begin
        next_en = 1'b1;
      end
      default: ;
    endcase
  end

  tsh_ram_sp #(
    .WIDTH(HEAD_W),
    .DEPTH(BUCKETS)
  ) u_heads (
    .i_clk(i_clk),
    .i_en(i_rst_n && head_en),
    .i_we(head_we),
    .i_addr(head_addr),
    .i_wdata(head_wdata),
    .o_rdata(head_rdata)
  );

  tsh_ram_sp #(
    .WIDTH(QP_W),
    .DEPTH(NUM_QP)
  ) u_links (
    .i_clk(i_clk),
    .i_en(i_rst_n && next_en),
    .i_we(next_we),
    .i_addr(next_addr),
    .i_wdata(next_wdata),
    .o_rdata(next_rdata)
  );

  // Walk of the detached list. A QP taken from the wait list is visited on
  // its own, so its link, which still points into the wait list, ends it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      has_cur_r <= 1'b0;
      last_r    <= 1'b0;
      single_r  <= 1'b0;
    end else begin
      if (i_walk_bucket) begin
        walk_bucket_r <= visit_us_r[BUCKET_W-1:0];
      end
      if (state_r == W_BUCKET_DATA) begin
        has_cur_r <= head_rdata[QP_W];
        cur_r     <= head_rdata[QP_W-1:0];
      end
      if (i_walk_paused) begin
        has_cur_r <= 1'b1;
        cur_r     <= paused_head_r[paused_pick];
      end
      if (state_r == W_WAIT_DATA) begin
        has_cur_r <= 1'b1;
        cur_r     <= wait_head_r;
        single_r  <= 1'b1;
      end
      if (state_r == W_NEXT_DATA) begin
        next_r   <= next_rdata;
        last_r   <= single_r || (next_rdata == cur_r);
        single_r <= 1'b0;
      end
      if (i_visit_done) begin
        has_cur_r <= !last_r;
        cur_r     <= next_r;
      end
    end
  end

  // List heads and tails
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      paused_valid_r <= '0;
      wait_valid_r   <= 1'b0;
    end else begin
      if (i_walk_paused) begin
        paused_valid_r[paused_pick] <= 1'b0;
      end
      if (state_r == W_WAIT_DATA) begin
        if (next_rdata == wait_head_r) begin
          wait_valid_r <= 1'b0;
        end
        wait_head_r <= next_rdata;
      end
      if ((state_r == W_LIST_END) && link_wait_r) begin
        wait_valid_r <= 1'b1;
        wait_tail_r  <= link_qp_r;
        if (!wait_valid_r) begin
          wait_head_r <= link_qp_r;
        end
      end
      if ((state_r == W_LIST_END) && !link_wait_r) begin
        paused_valid_r[link_prio_r] <= 1'b1;
        paused_tail_r[link_prio_r]  <= link_qp_r;
        if (!paused_valid_r[link_prio_r]) begin
          paused_head_r[link_prio_r] <= link_qp_r;
        end
      end
    end
  end

  // Link request
  always_ff @(posedge i_clk) begin
    if (take_link) begin
      link_qp_r     <= i_link_qp;
      link_bucket_r <= i_link_bucket;
      link_wait_r   <= (i_link_list == LINK_WAIT);
      link_prio_r   <= i_link_prio;
    end
    if (state_r == W_LINK_DATA) begin
      link_head_r <= head_rdata;
    end
  end

  // Orphans: QPs whose link was dropped because their old link is still
  // threaded, one bit per QP so that any number can wait. Every orphan is due
  // for a visit at each wheel step, a scan offers the due ones a 32-bit word
  // at a time, and an orphan leaves when the walk reads its old link.
  localparam int WORD_W = 32;
  localparam int WORDS = NUM_QP / WORD_W;
  localparam int WORD_IDX_W = $clog2(WORDS);
  localparam int BIT_IDX_W = $clog2(WORD_W);

  typedef logic [WORDS-1:0][WORD_W-1:0] qp_words_t;

  qp_words_t              orphan_r;
  qp_words_t              orphan_due_r;
  logic [WORD_IDX_W-1:0]  scan_word_r;
  logic [WORD_W-1:0]      scan_due;
  logic [BIT_IDX_W-1:0]   scan_pick;
  logic                   orphan_add;
  logic                   orphan_walked;

  always_comb begin
    scan_due  = orphan_r[scan_word_r] & orphan_due_r[scan_word_r];
    scan_pick = '0;
    for (int i = WORD_W - 1; i >= 0; i--) begin
      if (scan_due[i]) begin
        scan_pick = BIT_IDX_W'(i);
      end
    end
  end

  assign orphan_add     = i_link_valid && (state_r == W_IDLE) && link_threaded;
  assign orphan_walked  = (state_r == W_NEXT_DATA);
  assign o_orphan_valid = (scan_due != '0);
  assign o_orphan_qp    = {scan_word_r, scan_pick};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      orphan_r     <= '0;
      orphan_due_r <= '0;
      scan_word_r  <= '0;
    end else begin
      if (scan_due == '0) begin
        scan_word_r <= scan_word_r + WORD_IDX_W'(1);
      end
      if (i_walk_bucket) begin
        orphan_due_r <= orphan_r;
      end
      if (i_take_orphan) begin
        orphan_due_r[scan_word_r][scan_pick] <= 1'b0;
      end
      if (orphan_walked) begin
        orphan_r[cur_r[QP_W-1:BIT_IDX_W]][cur_r[BIT_IDX_W-1:0]]     <= 1'b0;
        orphan_due_r[cur_r[QP_W-1:BIT_IDX_W]][cur_r[BIT_IDX_W-1:0]] <= 1'b0;
      end
      if (orphan_add) begin
        orphan_r[i_link_qp[QP_W-1:BIT_IDX_W]][i_link_qp[BIT_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  // Linked bits, set when a link is made and cleared when the walk reads it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r <= '0;
    end else begin
      if ((state_r == W_LINK_HEAD) || (state_r == W_LIST_END)) begin
        linked_r[link_qp_r] <= 1'b1;
      end
      if (state_r == W_NEXT_DATA) begin
        linked_r[cur_r] <= 1'b0;
      end
    end
  end

  // Assertions
  a_linked_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((state_r == W_LINK_HEAD) || (state_r == W_LIST_END)) |-> !linked_r[link_qp_r]);

  a_walked_linked : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == W_NEXT_DATA) |-> linked_r[cur_r]);

  a_walk_when_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_walk_bucket || i_walk_paused || i_walk_wait || i_walk_next) |-> (state_r == W_IDLE) && !i_link_valid);

  a_walk_one_command : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({i_walk_bucket, i_walk_paused, i_walk_wait, i_walk_next}));

  a_bucket_needs_empty_walk : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_bucket |-> !has_cur_r && o_bucket_due);

  a_paused_needs_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_paused |-> !has_cur_r && o_paused_ready);

  a_wait_needs_entry : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_wait |-> !has_cur_r && wait_valid_r);

  a_next_needs_current : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_walk_next |-> has_cur_r);

  a_orphan_when_idle : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_take_orphan |-> o_orphan_valid && (state_r == W_IDLE) && !has_cur_r && !i_link_valid);

endmodule
