// Context store: 1,024 contexts of 80 bytes in one-port SRAM behind a 32-line
// fully associative write-back cache with per-QP locks. Every port offers into
// a request hold and a write-back hold, whose readies come from the holds and
// the reset alone, and the scheduler port may hold SCHED_LOCKS locks with a
// write-back hold entry for each. Accesses run down one in-order pipeline
// (S0 takes a held or newly offered write-back first, else the oldest request
// for a QP that is not locked, S1 compares the tags, S2 reads the line, S3
// returns it or merges the masked bytes), so a hit answers 3 cycles after it
// leaves S0. A miss holds the pipeline while the SRAM is read, and a dirty
// victim waits in a one-line eviction buffer until the next dirty victim
// displaces it or the store goes idle.
module tsh_ctx
  import tsh_pkg::*;
#(
  parameter int LINES = 32,
  parameter int LOCK_CYCLES = 8
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic [NUM_CTX_PORTS-1:0] i_req_valid,
  output logic [NUM_CTX_PORTS-1:0] o_req_ready,
  input ctx_req_t [NUM_CTX_PORTS-1:0] i_req,
  output logic [NUM_CTX_PORTS-1:0] o_rsp_valid,
  output ctx_t o_rsp_data,
  input logic [NUM_CTX_PORTS-1:0] i_wr_valid,
  output logic [NUM_CTX_PORTS-1:0] o_wr_ready,
  input ctx_wr_t [NUM_CTX_PORTS-1:0] i_wr,
  output logic o_init_done
);

  localparam int WAY_W = $clog2(LINES);
  // A taken write-back waits at most for the miss in progress (read and
  // fill, and the cycle that starts them) and one grant to each other port,
  // because no request leaves S0 while a write-back is held or offered.
  localparam int MISS_HOLD = 3;
  localparam int WRITE_WAIT = MISS_HOLD + NUM_CTX_PORTS - 1;
  localparam int SCHED_WRITE_WAIT = WRITE_WAIT + SCHED_LOCKS - 1;
  localparam int PORT_W = $clog2(NUM_CTX_PORTS);
  localparam int OUTSTANDING_W = 4;

  // Lock entries: one a port, and the scheduler's extra ones after them
  localparam int ENTRIES = NUM_CTX_PORTS + SCHED_LOCKS - 1;
  localparam int HOLD_DEPTH = SCHED_LOCKS;
  localparam int HOLD_CNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int AGE_W = 5;

  typedef logic [WAY_W-1:0] way_t;
  typedef logic [PORT_W-1:0] port_t;
  typedef logic [QP_W-1:0] qp_t;
  typedef logic [NUM_CTX_PORTS-1:0] port_vec_t;
  typedef logic [ENTRIES-1:0] entry_vec_t;
  typedef logic [LINES-1:0] line_vec_t;
  typedef logic [HOLD_CNT_W-1:0] hold_cnt_t;

  // The path manager also writes the byte holding the QP state.
  localparam ctx_mask_t PATH_STATE_MASK = CTX_MASK_PATH | ctx_group_mask(CTX_DB_LO, 1);
  localparam ctx_mask_t [NUM_CTX_PORTS-1:0] PORT_MASK = {
    CTX_MASK_ACK,
    CTX_MASK_CMPL,
    CTX_MASK_RESP,
    PATH_STATE_MASK,
    CTX_MASK_RETX,
    CTX_MASK_INFLIGHT,
    CTX_MASK_SCHED,
    CTX_MASK_ALL
  };

  typedef enum logic [1:0] {
    ST_SWEEP = 2'd0,
    ST_IDLE = 2'd1,
    ST_READ = 2'd2,
    ST_FILL = 2'd3
  } state_e;

  typedef struct packed {
    logic write;
    logic lock;
    port_t port;
    qp_t qp;
    ctx_mask_t mask;
    ctx_t data;
  } op_t;

  typedef struct packed {
    logic write;
    logic lock;
    port_t port;
    qp_t qp;
    way_t way;
    ctx_mask_t mask;
    ctx_t data;
  } line_op_t;

  function automatic port_vec_t rr_pick(input port_vec_t request, input port_t first);
    port_vec_t grant;
    logic found;
    port_t index;
    grant = '0;
    found = 1'b0;
    for (int i = 0; i < NUM_CTX_PORTS; i++) begin
      index = first + port_t'(i);
      if (!found && request[index]) begin
        grant[index] = 1'b1;
        found = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic int entry_port(input int entry);
    return (entry < NUM_CTX_PORTS) ? entry : int'(CTX_PORT_SCHED);
  endfunction

  function automatic int hold_depth(input int port);
    return (port == int'(CTX_PORT_SCHED)) ? HOLD_DEPTH : 1;
  endfunction

  function automatic port_t port_index(input port_vec_t onehot);
    port_t index;
    index = '0;
    for (int i = 0; i < NUM_CTX_PORTS; i++) begin
      if (onehot[i]) begin
        index = index | port_t'(i);
      end
    end
    return index;
  endfunction

  state_e state_r;
  state_e state_nxt;
  qp_t sweep_qp_r;

  // Holds
  port_vec_t port_open;
  port_vec_t req_held_r;
  port_vec_t req_held_nxt;
  ctx_req_t [NUM_CTX_PORTS-1:0] req_hold_r;
  port_vec_t req_take;
  port_vec_t req_pend_valid;
  ctx_req_t [NUM_CTX_PORTS-1:0] req_pend;
  port_vec_t [NUM_CTX_PORTS-1:0] elder_r;
  hold_cnt_t [NUM_CTX_PORTS-1:0] wr_count_r;
  hold_cnt_t [NUM_CTX_PORTS-1:0] wr_count_nxt;
  ctx_wr_t [NUM_CTX_PORTS-1:0][HOLD_DEPTH-1:0] wr_hold_r;
  port_vec_t wr_held;
  port_vec_t wr_room;
  port_vec_t wr_take;
  ctx_wr_t [NUM_CTX_PORTS-1:0] wr_offer;
  port_vec_t wr_pend_valid;
  ctx_wr_t [NUM_CTX_PORTS-1:0] wr_pend;

  // Locks and arbitration
  entry_vec_t lock_valid_r;
  entry_vec_t lock_valid_nxt;
  qp_t [ENTRIES-1:0] lock_qp_r;
  qp_t [ENTRIES-1:0] lock_qp_nxt;
  entry_vec_t lock_free_pick;
  port_vec_t lock_room;
  port_vec_t req_blocked;
  port_vec_t wr_grant;
  port_vec_t req_grant;
  port_t wr_first_r;
  port_t req_first_r;
  logic accept_en;
  logic s0_valid;
  op_t s0_op;

  // Pipeline
  logic s1_valid_r;
  op_t s1_op_r;
  line_vec_t s1_match;
  logic s1_hit;
  way_t s1_way;
  logic s1_go;
  logic s1_miss;
  logic s2_valid_r;
  logic s2_valid_nxt;
  line_op_t s2_op_r;
  line_op_t s2_op_nxt;
  logic s3_valid_r;
  line_op_t s3_op_r;
  logic s3_fwd_r;
  logic s3_line_write;
  ctx_t s3_base;
  ctx_t s3_merged;
  ctx_t fwd_line_r;

  // Miss
  logic miss_lock_r;
  port_t miss_port_r;
  qp_t miss_qp_r;
  way_t victim_r;
  way_t plru_victim;
  line_vec_t plru_avail;
  line_vec_t usable;
  logic victim_dirty;
  qp_t victim_qp;
  ctx_t fill_line;

  // Tags
  line_vec_t line_valid_r;
  line_vec_t line_valid_nxt;
  line_vec_t line_dirty_r;
  line_vec_t line_dirty_nxt;
  line_vec_t line_locked_r;
  line_vec_t line_locked_nxt;
  qp_t [LINES-1:0] line_qp_r;
  qp_t [LINES-1:0] line_qp_nxt;

  // Eviction buffer
  logic evb_valid_r;
  logic evb_valid_nxt;
  qp_t evb_qp_r;
  ctx_t evb_data_r;
  logic evb_match;
  logic evb_displace;
  logic evb_drain;

  // Memories
  logic dram_ren;
  way_t dram_raddr;
  logic dram_wen;
  way_t dram_waddr;
  ctx_t dram_wdata;
  ctx_t dram_rdata;
  logic sram_en;
  logic sram_we;
  qp_t sram_addr;
  ctx_t sram_wdata;
  ctx_t sram_rdata;

  // Holds. A port is open while its hold is empty, so its ready is a flop.
  // An offer taken while open joins S0 in the same cycle and stays in the
  // hold only if S0 does not pick it. A write-back keeps only its port's own
  // bytes.
  assign o_init_done = (state_r != ST_SWEEP);

  assign port_open = {NUM_CTX_PORTS{state_r != ST_SWEEP}};

  always_comb begin
    for (int p = 0; p < NUM_CTX_PORTS; p++) begin
      wr_held[p] = (wr_count_r[p] != '0);
      wr_room[p] = (int'(wr_count_r[p]) < hold_depth(p));
    end
  end

  assign o_req_ready = i_rst_n ? (port_open & ~req_held_r) : '0;
  assign o_wr_ready = i_rst_n ? (port_open & wr_room) : '0;
  assign req_take = i_req_valid & port_open & ~req_held_r;
  assign wr_take = i_wr_valid & port_open & wr_room;
  assign req_pend_valid = req_held_r | req_take;
  assign wr_pend_valid = wr_held | wr_take;

  always_comb begin
    for (int p = 0; p < NUM_CTX_PORTS; p++) begin
      req_pend[p] = req_held_r[p] ? req_hold_r[p] : i_req[p];
      wr_offer[p] = i_wr[p];
      for (int b = 0; b < CTX_BYTES; b++) begin
        if (!PORT_MASK[p][b]) begin
          wr_offer[p].mask[b] = 1'b0;
          wr_offer[p].data[b*8+:8] = '0;
        end
      end
      wr_pend[p] = wr_held[p] ? wr_hold_r[p][0] : wr_offer[p];
    end
  end

  assign req_held_nxt = req_pend_valid & ~req_grant;

  always_comb begin
    for (int p = 0; p < NUM_CTX_PORTS; p++) begin
      wr_count_nxt[p] = wr_count_r[p] + hold_cnt_t'(wr_take[p]) - hold_cnt_t'(wr_grant[p]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_held_r <= '0;
      wr_count_r <= '0;
    end else begin
      req_held_r <= req_held_nxt;
      wr_count_r <= wr_count_nxt;
    end
  end

  // Write-back holds leave from entry 0 in the order taken. A taken offer
  // that S0 does not pick goes behind the entries that stay.
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_CTX_PORTS; p++) begin
      if (req_take[p]) begin
        req_hold_r[p] <= i_req[p];
      end
      for (int e = 0; e < hold_depth(p); e++) begin
        if (wr_take[p] && (int'(wr_count_r[p]) - int'(wr_grant[p]) == e)) begin
          wr_hold_r[p][e] <= wr_offer[p];
        end else if (wr_grant[p] && wr_held[p] && (e + 1 < hold_depth(p))) begin
          wr_hold_r[p][e] <= wr_hold_r[p][e+1];
        end
      end
    end
  end

  // Age of the held requests. elder_r[q][p] is set when q's request was
  // already held as p's was taken. A request waits behind an older one for
  // the same QP, because otherwise a port that finds its QP locked at its
  // round-robin turn can be overtaken for ever by later requests for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      elder_r <= '0;
    end else begin
      for (int p = 0; p < NUM_CTX_PORTS; p++) begin
        if (req_take[p]) begin
          for (int q = 0; q < NUM_CTX_PORTS; q++) begin
            elder_r[q][p] <= req_held_r[q];
            elder_r[p][q] <= 1'b0;
          end
        end
      end
    end
  end

  // S0: lock and age check, and arbitration over the held and taken accesses
  // A locked request also waits while its port has no free lock entry.
  always_comb begin
    lock_room = '0;
    lock_free_pick = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (!lock_valid_r[e]) begin
        lock_room[entry_port(e)] = 1'b1;
        for (int f = 0; f < ENTRIES; f++) begin
          if (entry_port(f) == entry_port(e)) begin
            lock_free_pick[f] = (f == e);
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_CTX_PORTS; p++) begin
      req_blocked[p] = req_pend[p].lock && !lock_room[p];
      for (int e = 0; e < ENTRIES; e++) begin
        if (lock_valid_r[e] && (lock_qp_r[e] == req_pend[p].qp)) begin
          req_blocked[p] = 1'b1;
        end
      end
      for (int q = 0; q < NUM_CTX_PORTS; q++) begin
        if ((q != p) && req_held_r[q] && (req_take[p] || elder_r[q][p]) &&
            (req_hold_r[q].qp == req_pend[p].qp)) begin
          req_blocked[p] = 1'b1;
        end
      end
    end
  end

  assign accept_en = (state_r != ST_SWEEP) && (!s1_valid_r || (state_r == ST_IDLE));
  assign wr_grant = accept_en ? rr_pick(wr_pend_valid, wr_first_r) : '0;
  assign req_grant = (accept_en && !(|wr_pend_valid)) ? rr_pick(req_pend_valid & ~req_blocked, req_first_r) : '0;
  assign s0_valid = (|wr_grant) || (|req_grant);

  always_comb begin
    s0_op = '0;
    for (int p = 0; p < NUM_CTX_PORTS; p++) begin
      if (wr_grant[p]) begin
        s0_op.write = 1'b1;
        s0_op.port = port_t'(p);
        s0_op.qp = wr_pend[p].qp;
        s0_op.mask = wr_pend[p].mask;
        s0_op.data = wr_pend[p].data;
      end
      if (req_grant[p]) begin
        s0_op.lock = req_pend[p].lock;
        s0_op.port = port_t'(p);
        s0_op.qp = req_pend[p].qp;
      end
    end
  end

  // Lock table: an entry of the port is set when a locked read leaves S0,
  // and the entry of the QP that a write names is cleared when the write does
  always_comb begin
    lock_valid_nxt = lock_valid_r;
    lock_qp_nxt = lock_qp_r;
    for (int e = 0; e < ENTRIES; e++) begin
      if (wr_grant[entry_port(e)] && (lock_qp_r[e] == wr_pend[entry_port(e)].qp)) begin
        lock_valid_nxt[e] = 1'b0;
      end
      if (req_grant[entry_port(e)] && req_pend[entry_port(e)].lock && lock_free_pick[e]) begin
        lock_valid_nxt[e] = 1'b1;
        lock_qp_nxt[e] = req_pend[entry_port(e)].qp;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_valid_r <= '0;
      lock_qp_r <= '0;
      wr_first_r <= '0;
      req_first_r <= '0;
    end else begin
      lock_valid_r <= lock_valid_nxt;
      lock_qp_r <= lock_qp_nxt;
      if (|wr_grant) begin
        wr_first_r <= port_index(wr_grant) + port_t'(1);
      end
      if (|req_grant) begin
        req_first_r <= port_index(req_grant) + port_t'(1);
      end
    end
  end

  // S1: tag compare
  always_comb begin
    s1_way = '0;
    for (int w = 0; w < LINES; w++) begin
      s1_match[w] = line_valid_r[w] && (line_qp_r[w] == s1_op_r.qp);
      if (s1_match[w]) begin
        s1_way = s1_way | way_t'(w);
      end
    end
  end

  assign s1_hit = |s1_match;
  assign s1_go = s1_valid_r && (state_r == ST_IDLE) && s1_hit;
  assign s1_miss = s1_valid_r && (state_r == ST_IDLE) && !s1_hit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (accept_en) begin
      s1_valid_r <= s0_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept_en && s0_valid) begin
      s1_op_r <= s0_op;
    end
  end

  // Victim: an empty line if there is one, else the pseudo-LRU choice among
  // lines that are not locked. The line in S2 is left out because a write
  // there has already dropped its lock but not yet reached the data RAM.
  always_comb begin
    for (int w = 0; w < LINES; w++) begin
      usable[w] = !line_locked_r[w] && !(s2_valid_r && (s2_op_r.way == way_t'(w)));
    end
  end

  assign plru_avail = (&line_valid_r) ? usable : ~line_valid_r;

  tsh_ctx_plru #(
    .WAYS(LINES)
  ) u_plru (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_touch_valid(s1_go || (state_r == ST_FILL)),
    .i_touch_way((state_r == ST_FILL) ? victim_r : s1_way),
    .i_avail(plru_avail),
    .o_victim(plru_victim)
  );

  // Miss sequence
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_SWEEP: begin
        if (sweep_qp_r == qp_t'(NUM_QP - 1)) begin
          state_nxt = ST_IDLE;
        end
      end
      ST_IDLE: begin
        if (s1_miss) begin
          state_nxt = ST_READ;
        end
      end
      ST_READ: begin
        state_nxt = ST_FILL;
      end
      default: begin
        state_nxt = ST_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_SWEEP;
      sweep_qp_r <= '0;
    end else begin
      state_r <= state_nxt;
      if (state_r == ST_SWEEP) begin
        sweep_qp_r <= sweep_qp_r + qp_t'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_miss) begin
      miss_lock_r <= s1_op_r.lock;
      miss_port_r <= s1_op_r.port;
      miss_qp_r <= s1_op_r.qp;
      victim_r <= plru_victim;
    end
  end

  assign victim_dirty = line_valid_r[victim_r] && line_dirty_r[victim_r];
  assign victim_qp = line_qp_r[victim_r];
  assign evb_match = evb_valid_r && (evb_qp_r == miss_qp_r);
  assign fill_line = evb_match ? evb_data_r : sram_rdata;

  // S2: line read
  always_comb begin
    s2_valid_nxt = s1_go || (state_r == ST_FILL);
    s2_op_nxt.write = s1_op_r.write;
    s2_op_nxt.lock = s1_op_r.lock;
    s2_op_nxt.port = s1_op_r.port;
    s2_op_nxt.qp = s1_op_r.qp;
    s2_op_nxt.way = s1_way;
    s2_op_nxt.mask = s1_op_r.mask;
    s2_op_nxt.data = s1_op_r.data;
    if (state_r == ST_FILL) begin
      s2_op_nxt.write = 1'b0;
      s2_op_nxt.lock = miss_lock_r;
      s2_op_nxt.port = miss_port_r;
      s2_op_nxt.qp = miss_qp_r;
      s2_op_nxt.way = victim_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s3_fwd_r <= 1'b0;
    end else begin
      s2_valid_r <= s2_valid_nxt;
      s3_valid_r <= s2_valid_r;
      s3_fwd_r <= s3_line_write && s2_valid_r && (s3_op_r.way == s2_op_r.way);
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_nxt) begin
      s2_op_r <= s2_op_nxt;
    end
    if (s2_valid_r) begin
      s3_op_r <= s2_op_r;
    end
    if (s3_line_write) begin
      fwd_line_r <= s3_merged;
    end
  end

  // S3: answer or merge. A line written in the cycle its next reader read the
  // data RAM comes from the forward register, because the RAM returns the
  // old data then.
  assign s3_base = s3_fwd_r ? fwd_line_r : dram_rdata;
  assign s3_line_write = s3_valid_r && s3_op_r.write && (|s3_op_r.mask);

  always_comb begin
    for (int b = 0; b < CTX_BYTES; b++) begin
      s3_merged[b*8+:8] = s3_op_r.mask[b] ? s3_op_r.data[b*8+:8] : s3_base[b*8+:8];
    end
  end

  assign o_rsp_data = s3_base;

  always_comb begin
    for (int p = 0; p < NUM_CTX_PORTS; p++) begin
      o_rsp_valid[p] = i_rst_n && s3_valid_r && !s3_op_r.write && (s3_op_r.port == port_t'(p));
    end
  end

  // Tags, dirty and lock bits. Locks follow the accesses through S1 so that
  // a write and the next locked read of the line apply in order.
  always_comb begin
    line_valid_nxt = line_valid_r;
    line_dirty_nxt = line_dirty_r;
    line_locked_nxt = line_locked_r;
    line_qp_nxt = line_qp_r;
    if (s1_go) begin
      if (s1_op_r.write) begin
        line_locked_nxt[s1_way] = 1'b0;
      end else if (s1_op_r.lock) begin
        line_locked_nxt[s1_way] = 1'b1;
      end
    end
    if (state_r == ST_FILL) begin
      line_valid_nxt[victim_r] = 1'b1;
      line_qp_nxt[victim_r] = miss_qp_r;
      line_dirty_nxt[victim_r] = evb_match;
      line_locked_nxt[victim_r] = miss_lock_r;
    end
    if (s3_line_write) begin
      line_dirty_nxt[s3_op_r.way] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= '0;
      line_dirty_r <= '0;
      line_locked_r <= '0;
      line_qp_r <= '0;
    end else begin
      line_valid_r <= line_valid_nxt;
      line_dirty_r <= line_dirty_nxt;
      line_locked_r <= line_locked_nxt;
      line_qp_r <= line_qp_nxt;
    end
  end

  // Eviction buffer
  assign evb_displace = (state_r == ST_FILL) && victim_dirty && evb_valid_r && !evb_match;
  assign evb_drain = (state_r == ST_IDLE) && evb_valid_r && !s1_valid_r && !(|req_pend_valid) && !(|wr_pend_valid);

  always_comb begin
    evb_valid_nxt = evb_valid_r;
    if (state_r == ST_FILL) begin
      if (victim_dirty) begin
        evb_valid_nxt = 1'b1;
      end else if (evb_match) begin
        evb_valid_nxt = 1'b0;
      end
    end else if (evb_drain) begin
      evb_valid_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evb_valid_r <= 1'b0;
    end else begin
      evb_valid_r <= evb_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if ((state_r == ST_FILL) && victim_dirty) begin
      evb_qp_r <= victim_qp;
      evb_data_r <= dram_rdata;
    end
  end

  // Line data
  // The RAM controls are held off in reset, when the state is not yet known.
  assign dram_ren = i_rst_n && (s2_valid_r || (state_r == ST_READ));
  assign dram_raddr = (state_r == ST_READ) ? victim_r : s2_op_r.way;
  assign dram_wen = i_rst_n && (s3_line_write || (state_r == ST_FILL));
  assign dram_waddr = (state_r == ST_FILL) ? victim_r : s3_op_r.way;
  assign dram_wdata = (state_r == ST_FILL) ? fill_line : s3_merged;

  tsh_ram_1r1w #(
    .WIDTH(CTX_W),
    .DEPTH(LINES)
  ) u_line_ram (
    .i_clk(i_clk),
    .i_wen(dram_wen),
    .i_waddr(dram_waddr),
    .i_wdata(dram_wdata),
    .i_ren(dram_ren),
    .i_raddr(dram_raddr),
    .o_rdata(dram_rdata)
  );

  // Context SRAM: sweep, miss read, buffer write-back
  assign sram_en = i_rst_n && ((state_r == ST_SWEEP) || (state_r == ST_READ) || evb_displace || evb_drain);
  assign sram_we = (state_r != ST_READ);
  assign sram_addr = (state_r == ST_SWEEP) ? sweep_qp_r : ((state_r == ST_READ) ? miss_qp_r : evb_qp_r);
  assign sram_wdata = (state_r == ST_SWEEP) ? '0 : evb_data_r;

  tsh_ram_sp #(
    .WIDTH(CTX_W),
    .DEPTH(NUM_QP)
  ) u_ctx_ram (
    .i_clk(i_clk),
    .i_en(sram_en),
    .i_we(sram_we),
    .i_addr(sram_addr),
    .i_wdata(sram_wdata),
    .o_rdata(sram_rdata)
  );

  // Checks
  logic [NUM_CTX_PORTS-1:0][OUTSTANDING_W-1:0] outstanding_r;
  logic duplicate_tag;
  logic evb_also_cached;
  entry_vec_t lock_answered_r;
  logic [ENTRIES-1:0][AGE_W-1:0] lock_age_r;
  entry_vec_t lock_presented;
  entry_vec_t lock_answer;
  logic [HOLD_DEPTH-1:0][AGE_W-1:0] sched_wait_r;

  function automatic entry_vec_t lock_of_port(input int port, input qp_t qp);
    entry_vec_t match;
    for (int e = 0; e < ENTRIES; e++) begin
      match[e] = (entry_port(e) == port) && (lock_qp_r[e] == qp);
    end
    return match;
  endfunction

  // Age of every lock from its response to the write-back that names it
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      lock_presented[e] = lock_valid_r[e] && i_wr_valid[entry_port(e)] && (i_wr[entry_port(e)].qp == lock_qp_r[e]);
      lock_answer[e] = lock_valid_r[e] && o_rsp_valid[entry_port(e)] && s3_op_r.lock && (s3_op_r.qp == lock_qp_r[e]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_answered_r <= '0;
      lock_age_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (lock_answer[e]) begin
          lock_answered_r[e] <= 1'b1;
          lock_age_r[e] <= AGE_W'(1);
        end else if (lock_presented[e] || !lock_valid_r[e]) begin
          lock_answered_r[e] <= 1'b0;
        end else if (lock_answered_r[e] && (lock_age_r[e] != '1)) begin
          lock_age_r[e] <= lock_age_r[e] + AGE_W'(1);
        end
      end
    end
  end

  // Cycles each scheduler write-back has spent in its hold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_wait_r <= '0;
    end else begin
      for (int e = 0; e < HOLD_DEPTH; e++) begin
        if (wr_take[CTX_PORT_SCHED] && (int'(wr_count_r[CTX_PORT_SCHED]) - int'(wr_grant[CTX_PORT_SCHED]) == e)) begin
          sched_wait_r[e] <= AGE_W'(1);
        end else if (wr_grant[CTX_PORT_SCHED] && (e + 1 < HOLD_DEPTH)) begin
          sched_wait_r[e] <= sched_wait_r[e+1] + AGE_W'(1);
        end else if (sched_wait_r[e] != '1) begin
          sched_wait_r[e] <= sched_wait_r[e] + AGE_W'(1);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      for (int p = 0; p < NUM_CTX_PORTS; p++) begin
        outstanding_r[p] <= outstanding_r[p] + OUTSTANDING_W'(req_grant[p]) - OUTSTANDING_W'(o_rsp_valid[p]);
      end
    end
  end

  always_comb begin
    duplicate_tag = 1'b0;
    evb_also_cached = 1'b0;
    for (int a = 0; a < LINES; a++) begin
      for (int b = a + 1; b < LINES; b++) begin
        if (line_valid_r[a] && line_valid_r[b] && (line_qp_r[a] == line_qp_r[b])) begin
          duplicate_tag = 1'b1;
        end
      end
      if (evb_valid_r && line_valid_r[a] && (line_qp_r[a] == evb_qp_r)) begin
        evb_also_cached = 1'b1;
      end
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry_checks
    for (genvar f = e + 1; f < ENTRIES; f++) begin : g_pair
      a_one_entry_per_qp : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(lock_valid_r[e] && lock_valid_r[f] && (lock_qp_r[e] == lock_qp_r[f])));
    end

    a_lock_returned : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (lock_answered_r[e] && !lock_presented[e]) |-> (int'(lock_age_r[e]) < LOCK_CYCLES));

    a_lock_answered_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lock_answer[e] |-> !lock_answered_r[e]);
  end

  for (genvar p = 0; p < NUM_CTX_PORTS; p++) begin : g_port_checks
    a_lock_entry_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (req_grant[p] && req_pend[p].lock) |-> lock_room[p]);

    a_write_granted : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_pend_valid[p] |-> ##[0:WRITE_WAIT] wr_grant[p]);

    a_write_holds_lock : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_grant[p] |-> ((lock_valid_r & lock_of_port(p, wr_pend[p].qp)) != '0));

    a_write_taken_at_once : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_wr_valid[p] && !wr_take[p]) |-> (state_r == ST_SWEEP));

    a_write_own_bytes : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      wr_take[p] |-> ((i_wr[p].mask & ~PORT_MASK[p]) == '0));

    a_response_requested : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rsp_valid[p] |-> (outstanding_r[p] != '0));

    a_outstanding_bounded : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      outstanding_r[p] <= OUTSTANDING_W'(4));

    a_no_ready_in_sweep : assert property (@(posedge i_clk)
      (!i_rst_n || (state_r == ST_SWEEP)) |-> (!o_req_ready[p] && !o_wr_ready[p]));
  end

  // The other units send each write-back before their next locked request
  for (genvar p = 0; p < NUM_CTX_PORTS; p++) begin : g_single_lock
    if (p != int'(CTX_PORT_SCHED)) begin : g_rule
      a_write_before_relock : assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (req_take[p] && i_req[p].lock && lock_valid_r[p]) |-> wr_pend_valid[p]);
    end
  end

  for (genvar e = 0; e < HOLD_DEPTH; e++) begin : g_sched_hold
    a_sched_write_wait : assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(wr_count_r[CTX_PORT_SCHED]) > e) |-> (int'(sched_wait_r[e]) <= SCHED_WRITE_WAIT));
  end

  a_line_kept : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> (line_valid_r[s3_op_r.way] && (line_qp_r[s3_op_r.way] == s3_op_r.qp)));

  a_write_hits : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (s1_valid_r && s1_op_r.write && (state_r == ST_IDLE)) |-> s1_hit);

  a_single_grant : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $onehot0({wr_grant, req_grant}));

  a_unique_tags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !duplicate_tag && !evb_also_cached);

  a_victim_free : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_READ) |-> (!line_locked_r[victim_r] && !s2_valid_r));

  a_fill_alone : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_FILL) |-> (!s2_valid_r && !s3_valid_r));

  a_no_response_in_reset : assert property (@(posedge i_clk)
    !i_rst_n |-> (o_rsp_valid == '0));

endmodule
