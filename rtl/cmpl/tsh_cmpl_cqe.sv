// CQE writer. Each CQE takes the next index and phase of its CQ and joins the
// newest group of the gather queue when it is the next entry of the same CQ,
// the group is not issued yet, and neither the ring's end, a 4 KB boundary nor
// the 8-beat limit comes between. The oldest group leaves as one INCR burst,
// two CQEs a beat, once the address register is free, unless the CQE behind
// it is about to join. B responses come back in issue order on the one write
// ID, and each is reported with its CQ and CQE count.
module tsh_cmpl_cqe
  import tsh_pkg::*;
#(
    parameter int MAX_BURSTS   = CQE_BURSTS,
    parameter int GATHER_DEPTH = 16
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  cq_cfg_t [NUM_CQ-1:0]       i_cq_cfg,
    output logic    [NUM_CQ-1:0][15:0] o_cq_pi,

    input  logic                   i_req_valid,
    output logic                   o_req_ready,
    input  logic [       CQ_W-1:0] i_req_cq,
    input  logic [CQE_BYTES*8-1:0] i_req_entry,

    output logic         o_aw_valid,
    input  logic         i_aw_ready,
    output mem_a_t       o_aw,
    output logic         o_w_valid,
    input  logic         i_w_ready,
    output mem_w_t       o_w,
    input  logic         i_b_valid,
    input  logic   [1:0] i_b_resp,

    output logic                                 o_done_valid,
    output cqe_done_t                            o_done,
    output logic                                 o_written,
    output logic      [$clog2(MAX_BURSTS+1)-1:0] o_outstanding,
    output logic                                 o_idle
);

  localparam int ENTRY_W = CQE_BYTES * 8;
  localparam int PHASE_BIT = ENTRY_W - 8;
  localparam int FIELDS_W = 112;
  localparam int PSN_LO = 128;
  localparam int LO_W = 32;
  localparam int HI_W = ADDR_W - LO_W;
  localparam int BASE_LO_W = LO_W - 6;
  localparam int BEAT_ADDR_W = ADDR_W - 6;
  localparam int OUT_CNT_W = $clog2(MAX_BURSTS + 1);
  localparam int GATHER_PTR_W = $clog2(GATHER_DEPTH);
  localparam int GATHER_CNT_W = $clog2(GATHER_DEPTH + 1);
  localparam int WRITTEN_W = $clog2(MAX_BURSTS * CQE_BURST_ENTRIES + 1);

  typedef logic [OUT_CNT_W-1:0] out_cnt_t;
  typedef logic [GATHER_PTR_W-1:0] gather_ptr_t;
  typedef logic [GATHER_CNT_W-1:0] gather_cnt_t;
  typedef logic [CQE_COUNT_W-1:0] count_t;

  // The fields of a CQE that can be nonzero (bytes 0 to 13, the PSN, the phase)
  typedef struct packed {
    logic                phase;
    logic [PSN_W-1:0]    psn;
    logic [FIELDS_W-1:0] fields;
  } kept_t;

  typedef struct packed {
    logic [CQ_W-1:0]        cq;
    logic [BEAT_ADDR_W-1:0] beat_addr;
    logic                   odd;
    count_t                 count;
  } group_t;

  typedef struct packed {
    logic   odd;
    count_t count;
  } wjob_t;

  typedef struct packed {
    logic [CQ_W-1:0] cq;
    count_t          count;
  } burst_t;

  function automatic logic [ENTRY_W-1:0] expand(input kept_t kept);
    logic [ENTRY_W-1:0] entry;
    entry                = '0;
    entry[FIELDS_W-1:0]  = kept.fields;
    entry[PSN_LO+:PSN_W] = kept.psn;
    entry[PHASE_BIT]     = kept.phase;
    return entry;
  endfunction

  // Take stage
  logic                                take;
  cq_cfg_t                             cfg_sel;
  logic        [           15:0]       pi_sel;
  logic        [           15:0]       index_mask;
  logic        [           15:0]       index;
  logic                                phase;
  logic        [     NUM_CQ-1:0][15:0] pi_r;

  // Stage 1
  logic                                s1_valid_r;
  logic        [       CQ_W-1:0]       s1_cq_r;
  kept_t                               s1_kept_r;
  logic                                s1_odd_r;
  logic                                s1_wrap_r;
  logic        [         LO_W:0]       s1_lo_sum_r;
  logic        [       HI_W-1:0]       s1_base_hi_r;
  logic                                s1_advance;
  logic                                s1_at_boundary;
  logic        [BEAT_ADDR_W-1:0]       s1_beat_addr;
  logic                                joinable;
  logic                                join_open;

  // Gather queue and groups
  kept_t                               gather_r          [GATHER_DEPTH];
  gather_ptr_t                         gather_wr_r;
  gather_ptr_t                         gather_rd_r;
  gather_cnt_t                         gather_count_r;
  logic                                gather_room;
  logic                                open_valid_r;
  group_t                              open_r;
  group_t                              new_group;
  logic                                closed_push;
  logic                                closed_push_ready;
  logic                                closed_valid;
  group_t                              closed_head;

  // Issue
  logic                                issue_slot;
  logic                                issue_closed;
  logic                                issue_open;
  logic                                issue;
  group_t                              issue_group;
  logic        [            4:0]       issue_beats;
  logic                                aw_valid_r;
  mem_a_t                              aw_r;
  logic                                out_push_ready;
  logic                                out_pop_valid;
  burst_t                              out_pop;
  out_cnt_t                            out_count;
  logic                                wjob_push_ready;
  logic                                wjob_valid;
  wjob_t                               wjob_head;

  // Write data
  logic                                job_free;
  logic                                job_from_fifo;
  logic                                job_from_issue;
  logic                                job_load;
  logic                                job_active_r;
  logic                                job_first_r;
  logic                                job_odd_r;
  count_t                              job_left_r;
  logic                                beat_load;
  logic                                upper_only;
  logic                                two_entries;
  count_t                              consume;
  logic        [    ENTRY_W-1:0]       entry_first;
  logic        [    ENTRY_W-1:0]       entry_second;
  logic                                w_valid_r;
  mem_w_t                              w_r;

  // Reports
  logic        [  WRITTEN_W-1:0]       written_left_r;

  // Ring index and phase
  assign s1_advance  = s1_valid_r && gather_room;
  assign o_req_ready = i_rst_n && (!s1_valid_r || s1_advance);
  assign take        = i_req_valid && o_req_ready;
  assign cfg_sel     = i_cq_cfg[i_req_cq];
  assign pi_sel      = pi_r[i_req_cq];

  always_comb begin
    for (int i = 0; i < 16; i++) begin
      index_mask[i] = (4'(i) < cfg_sel.log_size);
    end
    index = pi_sel & index_mask;
    phase = !pi_sel[cfg_sel.log_size];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pi_r <= '0;
    end else if (take) begin
      pi_r[i_req_cq] <= pi_sel + 16'd1;
    end
  end

  assign o_cq_pi = pi_r;

  // Stage 1: low address word. The base is 64-byte aligned and the entry
  // offset is index * 32, so the low sum can carry into the high part.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else if (take) begin
      s1_valid_r <= 1'b1;
    end else if (s1_advance) begin
      s1_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      s1_cq_r          <= i_req_cq;
      s1_kept_r.fields <= i_req_entry[FIELDS_W-1:0];
      s1_kept_r.psn    <= i_req_entry[PSN_LO+:PSN_W];
      s1_kept_r.phase  <= phase;
      s1_odd_r         <= index[0];
      s1_wrap_r        <= (index == 16'd0);
      s1_lo_sum_r      <= {1'b0, cfg_sel.base[BASE_LO_W-1:0], 6'b0} + {12'b0, index, 5'b0};
      s1_base_hi_r     <= cfg_sel.base[41:BASE_LO_W];
    end
  end

  // Stage 2: join the open group or start a new one
  assign s1_at_boundary = (s1_lo_sum_r[11:5] == '0);
  assign s1_beat_addr = {s1_base_hi_r + HI_W'(s1_lo_sum_r[LO_W]), s1_lo_sum_r[LO_W-1:6]};
  assign joinable       = open_valid_r && (open_r.cq == s1_cq_r) && !s1_wrap_r && !s1_at_boundary
                          && ((CQE_COUNT_W + 1)'(open_r.odd) + (CQE_COUNT_W + 1)'(open_r.count)
                              < (CQE_COUNT_W + 1)'(CQE_BURST_ENTRIES));
  assign join_open = s1_advance && joinable && !issue_open;
  assign closed_push = s1_advance && !join_open && open_valid_r && !issue_open;

  always_comb begin
    new_group           = '0;
    new_group.cq        = s1_cq_r;
    new_group.beat_addr = s1_beat_addr;
    new_group.odd       = s1_odd_r;
    new_group.count     = count_t'(1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_valid_r <= 1'b0;
    end else begin
      if (issue_open) begin
        open_valid_r <= 1'b0;
      end
      if (s1_advance && !join_open) begin
        open_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (join_open) begin
      open_r.count <= open_r.count + count_t'(1);
    end else if (s1_advance) begin
      open_r <= new_group;
    end
  end

  tsh_fifo #(
      .WIDTH($bits(group_t)),
      .DEPTH(GATHER_DEPTH)
  ) u_closed (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(closed_push),
      .o_push_ready(closed_push_ready),
      .i_push_data (open_r),
      .o_pop_valid (closed_valid),
      .i_pop_ready (issue_closed),
      .o_pop_data  (closed_head),
      .o_count     ()
  );

  // Gather queue, written in arrival order and read one or two entries a beat
  assign gather_room = (gather_count_r < gather_cnt_t'(GATHER_DEPTH));

  always_ff @(posedge i_clk) begin
    if (s1_advance) begin
      gather_r[gather_wr_r] <= s1_kept_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_wr_r    <= '0;
      gather_rd_r    <= '0;
      gather_count_r <= '0;
    end else begin
      if (s1_advance) begin
        gather_wr_r <= gather_wr_r + gather_ptr_t'(1);
      end
      if (beat_load) begin
        gather_rd_r <= gather_rd_r + gather_ptr_t'(consume);
      end
      gather_count_r <= gather_count_r + gather_cnt_t'(s1_advance)
                        - (beat_load ? gather_cnt_t'(consume) : '0);
    end
  end

  // Issue: closed groups first, then the open one unless the CQE behind it
  // is about to join. A CQE held for room still holds the group. That cannot
  // deadlock, because a group that fills the gather queue is no longer
  // joinable, and the entries of every other group drain once it is issued.
  assign issue_slot   = !aw_valid_r && out_push_ready && wjob_push_ready;
  assign issue_closed = issue_slot && closed_valid;
  assign issue_open   = issue_slot && !closed_valid && open_valid_r && !(s1_valid_r && joinable);
  assign issue        = issue_closed || issue_open;
  assign issue_group  = closed_valid ? closed_head : open_r;
  assign issue_beats  = (5'(issue_group.odd) + 5'(issue_group.count) + 5'd1) >> 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
    end else if (issue) begin
      aw_valid_r <= 1'b1;
    end else if (i_aw_ready) begin
      aw_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      aw_r.addr <= {issue_group.beat_addr, 6'b0};
      aw_r.len  <= 8'(issue_beats - 5'd1);
    end
  end

  assign o_aw_valid = aw_valid_r;
  assign o_aw       = aw_r;

  // B responses come back in issue order on the single write ID
  tsh_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_BURSTS)
  ) u_outstanding (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue),
      .o_push_ready(out_push_ready),
      .i_push_data ({issue_group.cq, issue_group.count}),
      .o_pop_valid (out_pop_valid),
      .i_pop_ready (i_b_valid),
      .o_pop_data  (out_pop),
      .o_count     (out_count)
  );

  tsh_fifo #(
      .WIDTH($bits(wjob_t)),
      .DEPTH(GATHER_DEPTH)
  ) u_wjobs (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue && !job_from_issue),
      .o_push_ready(wjob_push_ready),
      .i_push_data ({issue_group.odd, issue_group.count}),
      .o_pop_valid (wjob_valid),
      .i_pop_ready (job_load),
      .o_pop_data  (wjob_head),
      .o_count     ()
  );

  // Write data: a burst that starts on an odd entry fills the upper half of
  // its first beat only, and one that ends on an even entry the lower half of
  // its last beat.
  // A job is loaded as the last beat of the one before it leaves, and an
  // issued burst goes straight to the data side when no job waits.
  assign job_free       = !job_active_r || (beat_load && (job_left_r == consume));
  assign job_from_fifo  = job_free && wjob_valid;
  assign job_from_issue = job_free && !wjob_valid && issue;
  assign job_load       = job_from_fifo || job_from_issue;
  assign beat_load      = job_active_r && (!w_valid_r || i_w_ready);
  assign upper_only     = job_first_r && job_odd_r;
  assign two_entries    = !upper_only && (job_left_r >= count_t'(2));
  assign consume        = two_entries ? count_t'(2) : count_t'(1);
  assign entry_first    = expand(gather_r[gather_rd_r]);
  assign entry_second   = expand(gather_r[gather_rd_r+gather_ptr_t'(1)]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_active_r <= 1'b0;
    end else if (job_load) begin
      job_active_r <= 1'b1;
    end else if (beat_load && (job_left_r == consume)) begin
      job_active_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_from_fifo) begin
      job_first_r <= 1'b1;
      job_odd_r   <= wjob_head.odd;
      job_left_r  <= wjob_head.count;
    end else if (job_from_issue) begin
      job_first_r <= 1'b1;
      job_odd_r   <= issue_group.odd;
      job_left_r  <= issue_group.count;
    end else if (beat_load) begin
      job_first_r <= 1'b0;
      job_left_r  <= job_left_r - consume;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r <= 1'b0;
    end else if (beat_load) begin
      w_valid_r <= 1'b1;
    end else if (i_w_ready) begin
      w_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_load) begin
      w_r.last <= (job_left_r == consume);
      if (upper_only) begin
        w_r.data <= {entry_first, {ENTRY_W{1'b0}}};
        w_r.strb <= {{CQE_BYTES{1'b1}}, {CQE_BYTES{1'b0}}};
      end else if (two_entries) begin
        w_r.data <= {entry_second, entry_first};
        w_r.strb <= '1;
      end else begin
        w_r.data <= {{ENTRY_W{1'b0}}, entry_first};
        w_r.strb <= {{CQE_BYTES{1'b0}}, {CQE_BYTES{1'b1}}};
      end
    end
  end

  assign o_w_valid = w_valid_r;
  assign o_w       = w_r;

  // The report is registered, so the B response does not reach the register
  // port in the cycle it arrives. The CQEs it covers are counted one a cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_done_valid   <= 1'b0;
      written_left_r <= '0;
    end else begin
      o_done_valid <= i_b_valid && out_pop_valid;
      written_left_r <= written_left_r + (o_done_valid ? WRITTEN_W'(o_done.count) : '0)
                        - ((written_left_r != '0) ? WRITTEN_W'(1) : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_b_valid) begin
      o_done.cq    <= out_pop.cq;
      o_done.count <= out_pop.count;
      o_done.error <= (i_b_resp != AXI_OKAY);
    end
  end

  assign o_written     = (written_left_r != '0);
  assign o_outstanding = out_count;

  // Nothing gathered, grouped, in the write channels or awaiting its response
  assign o_idle = !s1_valid_r && (gather_count_r == '0) && !open_valid_r && !closed_valid && !aw_valid_r
                  && !wjob_valid && !job_active_r && !w_valid_r && !out_pop_valid && !o_done_valid;

  // Elaboration checks
  if ((GATHER_DEPTH & (GATHER_DEPTH - 1)) != 0 || GATHER_DEPTH < 2) begin : g_gather_check
    $error("tsh_cmpl_cqe: GATHER_DEPTH must be a power of two, at least 2");
  end

  // Assertions
  a_b_has_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> out_pop_valid);

  a_outstanding_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count <= out_cnt_t'(MAX_BURSTS));

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_aw_valid && !i_aw_ready) |=> (o_aw_valid && $stable(
      o_aw
  )));

  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_w_valid && !i_w_ready) |=> (o_w_valid && $stable(
      o_w
  )));

  a_configured_cq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take |-> cfg_sel.valid);

  a_closed_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) closed_push |-> closed_push_ready);

  a_gather_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    gather_count_r <= gather_cnt_t'(GATHER_DEPTH));

  a_beat_has_entries :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    beat_load |-> (gather_count_r >= gather_cnt_t'(consume)));

  a_burst_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid |-> (o_aw.len < 8'(CQE_BURST_BEATS)));

  a_burst_in_4k :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_aw_valid |-> ((7'(o_aw.addr[11:6]) + 7'(o_aw.len)) < 7'd64));

  // The open group is the newest, so groups leave in the order of their
  // CQEs, which the completion unit's done queue relies on
  a_issue_oldest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue_open |-> !closed_valid);

  a_group_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> (issue_group.count != '0));

  a_written_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid |-> (written_left_r <= WRITTEN_W'(MAX_BURSTS * CQE_BURST_ENTRIES)));

endmodule
