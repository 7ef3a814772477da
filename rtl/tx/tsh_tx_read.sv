// Read issuer: takes each job, queues it for the segmenter with its payload
// length, and reads that payload in address order with reads that end at the
// next 4 KB boundary or at the end of the payload. A read needs a free tag and
// room under the commit cap, and the next job is taken once every read of the
// current one is out.
module tsh_tx_read
  import tsh_pkg::*;
  import tsh_tx_pkg::*;
(
  input  logic                 i_clk,
  input  logic                 i_rst_n,
  input  logic                 i_job_valid,
  output logic                 o_job_ready,
  input  tx_job_t              i_job,
  output logic                 o_ar_valid,
  input  logic                 i_ar_ready,
  output mem_a_t               o_ar,
  input  logic                 i_read_done,
  input  logic [COMMIT_W-1:0]  i_uncommit,
  output logic                 o_queue_valid,
  input  logic                 i_queue_pop,
  output job_entry_t           o_queue_entry,
  output logic [JOB_CNT_W:0]   o_jobs,
  output logic                 o_busy,
  output logic [TAG_CNT_W-1:0] o_reads_out,
  output logic [COMMIT_W-1:0]  o_committed
);

  localparam logic [COMMIT_W-1:0] COMMIT_CAP = COMMIT_W'(COMMIT_CAP_BYTES);
  localparam logic [TAG_CNT_W-1:0] READ_TAGS = TAG_CNT_W'(PAYLOAD_READS);
  localparam int TAKE_W = 13;
  localparam int QUEUED_W = $clog2(JOB_QUEUE_DEPTH + 1);

  typedef enum logic [2:0] {
    R_IDLE,
    R_LEN,
    R_CALC1,
    R_CALC2,
    R_ISSUE
  } read_state_e;

  read_state_e state_r;
  read_state_e state_nxt;

  // Job
  tx_job_t              job_r;
  logic [JOB_LEN_W-1:0] span_r;
  logic [JOB_LEN_W-1:0] span_nxt;
  logic [JOB_LEN_W-1:0] bytes;
  logic                 ends_wr;
  job_entry_t           entry;
  logic                 job_fire;

  // Read cursor
  logic [ADDR_W-1:0]    addr_r;
  logic [ADDR_W-1:0]    addr_nxt;
  logic [ADDR_W-13:0]   next_page_r;
  logic [JOB_LEN_W-1:0] remain_r;
  logic [JOB_LEN_W-1:0] remain_nxt;
  logic [JOB_LEN_W-1:0] left_r;
  logic [TAKE_W-1:0]    to_page;
  logic [TAKE_W-1:0]    take_r;
  logic [TAKE_W-1:0]    take_nxt;
  logic [6:0]           last_beat;
  logic [7:0]           len_r;

  // Read port and credits
  logic                 ar_valid_r;
  mem_a_t               ar_r;
  logic                 ar_free;
  logic                 issue;
  logic [TAG_CNT_W-1:0] reads_r;
  logic [COMMIT_W-1:0]  room_r;

  // Job queue
  logic                 push;
  logic                 push_ready;
  logic [QUEUED_W-1:0]  queued;
  logic [QUEUED_W-1:0]  queued_nxt;
  logic                 job_ready_r;

  assign o_job_ready = job_ready_r;
  assign job_fire    = i_job_valid && o_job_ready;
  assign ar_free     = !ar_valid_r || i_ar_ready;
  assign issue       = (state_r == R_ISSUE) && ar_free && (reads_r < READ_TAGS)
                       && (COMMIT_W'(take_r) <= room_r);

  // Payload of the job: npkts whole packets, cut short by the end of the WR
  always_comb begin
    span_nxt = JOB_LEN_W'(i_job.npkts) << (4'd10 + 4'(i_job.mtu));
    ends_wr  = (job_r.bytes_left <= LEN_W'(span_r));
    if (job_r.probe) begin
      bytes = '0;
    end else if (ends_wr) begin
      bytes = job_r.bytes_left[JOB_LEN_W-1:0];
    end else begin
      bytes = span_r;
    end
  end

  // Queue entry
  always_comb begin
    entry             = '0;
    entry.qp          = job_r.qp;
    entry.sq_idx      = job_r.sq_idx;
    entry.retx        = job_r.retx;
    entry.probe       = job_r.probe;
    entry.prio        = job_r.prio;
    entry.ipv6        = job_r.ipv6;
    entry.route       = job_r.route;
    entry.sport       = job_r.sport;
    entry.path_idx    = job_r.path_idx;
    entry.dest_qp     = job_r.dest_qp;
    entry.psn         = job_r.psn;
    entry.remote_addr = job_r.remote_addr;
    entry.rkey        = job_r.rkey;
    entry.msg_length  = job_r.msg_length;
    entry.imm         = job_r.imm;
    entry.wr_first    = job_r.wr_first;
    entry.write_imm   = (job_r.wr_opcode == WR_WRITE_IMM);
    entry.mtu         = job_r.mtu;
    entry.offset      = job_r.local_addr[5:0];
    entry.bytes       = bytes;
    entry.ends_wr     = ends_wr;
  end

  assign push = (state_r == R_LEN);

  // Read sequence
  assign to_page   = 13'h1000 - {1'b0, addr_r[11:0]};
  assign last_beat = 7'((TAKE_W'(addr_r[5:0]) + take_r - TAKE_W'(1)) >> 6);

  always_comb begin
    state_nxt  = state_r;
    addr_nxt   = addr_r;
    remain_nxt = remain_r;
    take_nxt   = take_r;

    case (state_r)
      R_IDLE: begin
        if (job_fire) begin
          state_nxt = R_LEN;
        end
      end

      R_LEN: begin
        addr_nxt   = job_r.local_addr;
        remain_nxt = bytes;
        state_nxt  = (bytes == '0) ? R_IDLE : R_CALC1;
      end

      // Bytes up to the next 4 KB boundary or the end of the payload
      R_CALC1: begin
        take_nxt  = (remain_r < JOB_LEN_W'(to_page)) ? TAKE_W'(remain_r) : to_page;
        state_nxt = R_CALC2;
      end

      R_CALC2: begin
        state_nxt = R_ISSUE;
      end

      R_ISSUE: begin
        if (issue) begin
          addr_nxt   = {next_page_r, 12'h000};
          remain_nxt = left_r;
          state_nxt  = (left_r == '0) ? R_IDLE : R_CALC1;
        end
      end

      default: state_nxt = R_IDLE;
    endcase
  end

  // Job ready from flops: idle in the next cycle with room in the queue
  assign queued_nxt = queued + QUEUED_W'(push) - QUEUED_W'(o_queue_valid && i_queue_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= R_IDLE;
      job_ready_r <= 1'b0;
      ar_valid_r  <= 1'b0;
      reads_r     <= '0;
      room_r      <= COMMIT_CAP;
    end else begin
      state_r     <= state_nxt;
      job_ready_r <= (state_nxt == R_IDLE) && (queued_nxt < QUEUED_W'(JOB_QUEUE_DEPTH));
      ar_valid_r  <= issue || (ar_valid_r && !i_ar_ready);
      reads_r     <= reads_r + TAG_CNT_W'(issue) - TAG_CNT_W'(i_read_done);
      room_r      <= room_r - (issue ? COMMIT_W'(take_r) : '0) + i_uncommit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (job_fire) begin
      job_r  <= i_job;
      span_r <= span_nxt;
    end
    addr_r      <= addr_nxt;
    remain_r    <= remain_nxt;
    take_r      <= take_nxt;
    next_page_r <= addr_r[ADDR_W-1:12] + (ADDR_W - 12)'(1);
    if (state_r == R_CALC2) begin
      len_r  <= 8'(last_beat);
      left_r <= remain_r - JOB_LEN_W'(take_r);
    end
    if (issue) begin
      ar_r.addr <= {addr_r[ADDR_W-1:6], 6'h00};
      ar_r.len  <= len_r;
    end
  end

  tsh_fifo #(
    .WIDTH($bits(job_entry_t)),
    .DEPTH(JOB_QUEUE_DEPTH)
  ) u_job_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(push),
    .o_push_ready(push_ready),
    .i_push_data (entry),
    .o_pop_valid (o_queue_valid),
    .i_pop_ready (i_queue_pop),
    .o_pop_data  (o_queue_entry),
    .o_count     (queued)
  );

  assign o_ar_valid  = ar_valid_r;
  assign o_ar        = ar_r;
  assign o_jobs      = (JOB_CNT_W + 1)'(queued) + (JOB_CNT_W + 1)'(push);
  assign o_busy      = (state_r != R_IDLE) || ar_valid_r || (queued != '0);
  assign o_reads_out = reads_r;
  assign o_committed = COMMIT_CAP - room_r;

  // Assertions
  a_read_tags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reads_r <= READ_TAGS);

  a_commit_cap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    room_r <= COMMIT_CAP);

  a_ar_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_ar_valid && !i_ar_ready) |=> (o_ar_valid && $stable(o_ar)));

  a_read_within_4k : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ar_valid |-> ((13'(o_ar.addr[11:6]) + 13'(o_ar.len)) < 13'd64));

  a_queue_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    push |-> push_ready);

  a_job_ready_state : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> (o_job_ready == ((state_r == R_IDLE) && push_ready)));

  a_take_nonzero : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (state_r == R_ISSUE) |-> (take_r != '0) && (take_r <= 13'h1000));

endmodule
