// Transmit builder. Each job's payload is read in bursts of up to 4 KB and the
// job waits in a queue while the segmenter cuts its packets, each of which
// holds one of 16 frame slots until its frame leaves. Payload is staged in
// 1 KB pages, and a frame becomes eligible only when all of it is staged and
// its CRC is known. We keep the read-error and flush rules here.
module tsh_tx
  import tsh_pkg::*;
  import tsh_tx_pkg::*;
(
  input  logic                   i_clk,
  input  logic                   i_rst_n,
  input  port_cfg_t              i_cfg,
  input  route_t [NUM_ROUTE-1:0] i_routes,
  input  logic [NUM_PRIO-1:0]    i_xoff,
  input  logic                   i_job_valid,
  output logic                   o_job_ready,
  input  tx_job_t                i_job,
  input  logic                   i_ack_valid,
  output logic                   o_ack_ready,
  input  ack_frame_t             i_ack,
  output logic                   o_ack_free_valid,
  output logic [2:0]             o_ack_free_prio,
  output logic                   o_ar_valid,
  input  logic                   i_ar_ready,
  output mem_a_t                 o_ar,
  input  logic                   i_r_valid,
  output logic                   o_r_ready,
  input  mem_r_t                 i_r,
  output logic                   o_tx_tvalid,
  input  logic                   i_tx_tready,
  output logic [DATA_W-1:0]      o_tx_tdata,
  output logic [KEEP_W-1:0]      o_tx_tkeep,
  output logic                   o_tx_tlast,
  output logic                   o_loss_valid,
  input  logic                   i_loss_ready,
  output local_loss_t            o_loss,
  output logic                   o_err_valid,
  input  logic                   i_err_ready,
  output err_req_t               o_err,
  input  logic                   i_flush_valid,
  output logic                   o_flush_ready,
  input  err_req_t               i_flush,
  input  logic                   i_acked_valid,
  input  free_req_t              i_acked,
  output logic                   o_idle,
  output cnt_vec_t               o_cnt
);

  localparam int ERR_DEPTH = 8;
  localparam int FAILED_QPS = 8;
  localparam int LOSS_DEPTH = 2;
  localparam int XOFF_AGE_W = 3;
  localparam int XOFF_START_LIMIT = 4;
  localparam int FILL_AHEAD = 2;
  localparam int FILL_CNT_W = 4;

  // Pause input, and no transfer is accepted before the first cycle out of reset
  logic [NUM_PRIO-1:0] xoff_r;
  logic                running_r;
  logic                read_job_ready;
  logic                ackq_ready;
  logic                job_drop_ready_r;
  logic                flush_ready_r;
  logic                flush_ready_nxt;
  logic                ack_valid;
  ack_frame_t          ack_in;
  logic                ack_held_r;
  ack_frame_t          ack_held_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_r    <= '0;
      running_r <= 1'b0;
    end else begin
      xoff_r    <= i_xoff;
      running_r <= 1'b1;
    end
  end

  // Frame slots and staging pages
  logic                    slot_avail;
  logic [SLOT_IDX_W-1:0]   slot_free;
  logic                    data_avail;
  logic [SLOT_IDX_W-1:0]   data_slot;
  logic                    discard;
  logic                    page_avail;
  logic [PAGE_W-1:0]       page_next;
  logic                    wr_phase_r;
  logic                    slots_used;
  pkt_desc_t               fill_desc;
  logic [QP_W-1:0]         done_qp;
  logic [JOB_TAG_W-1:0]    done_job_tag;
  logic [SQ_IDX_W-1:0]     done_sq_idx;
  logic                    done_retx;
  logic [PSN_W-1:0]        done_psn;
  pkt_desc_t               prep_desc;
  page_list_t              prep_pages;
  logic [31:0]             prep_crc;
  logic                    flush_hit_any;
  logic                    release_covered;

  // Read issuer and segmenter
  logic                    queue_valid;
  logic                    queue_pop;
  job_entry_t              queue_entry;
  logic [JOB_CNT_W:0]      jobs;
  logic                    read_busy;
  logic                    pkt_valid;
  logic [SLOT_IDX_W-1:0]   pkt_slot;
  pkt_desc_t               pkt;
  logic                    read_done;
  logic [COMMIT_W-1:0]     uncommit;
  logic                    seg_busy;
  logic                    seg_slot_wait;
  logic [QP_W-1:0]         seg_qp;
  logic [TAG_CNT_W-1:0]    reads_out;
  logic [COMMIT_W-1:0]     committed;

  // Filler
  logic                    fq_valid;
  logic                    fq_pop;
  logic [SLOT_IDX_W-1:0]   fq_slot;
  logic [$clog2(FILL_AHEAD+1)-1:0] fq_count;
  logic                    fq_ready;
  logic                    fill_hold;
  logic [FILL_CNT_W-1:0]   fill_held_r;
  logic [FILL_CNT_W-1:0]   failed_free;
  logic                    page_take;
  logic                    wait_page;
  logic                    fill_wr_en;
  logic [LINE_ADDR_W-1:0]  fill_wr_addr;
  logic [LINE_W-1:0]       fill_wr_data;
  logic                    done_valid;
  fill_done_t              done;
  logic                    fill_busy;
  logic                    done_killed;
  logic                    done_drop;
  logic                    done_report;
  logic                    done_fail;

  // Output
  logic                    data_take;
  logic                    data_cancel;
  logic [SLOT_IDX_W-1:0]   prep_slot;
  logic                    ack_head_valid;
  ack_entry_t              ack_head;
  logic                    ack_pop;
  logic [2:0]              ack_pop_prio;
  logic                    ackq_empty;
  logic                    out_rd_en;
  logic [LINE_ADDR_W-1:0]  out_rd_addr;
  logic [LINE_W-1:0]       stage_rdata;
  logic                    stage_en;
  logic                    sent_valid;
  logic                    sent_ack;
  logic [SLOT_IDX_W-1:0]   sent_slot;
  opcode_e                 sent_opcode;
  logic                    sent_retx;
  logic                    sent_data;
  logic                    frame_start;
  logic [2:0]              frame_start_prio;
  logic                    out_busy;

  // Kill of a job after a read error
  logic                    kill_valid_r;
  logic [JOB_TAG_W-1:0]    kill_tag_r;

  // QPs with a read error whose flush has not arrived yet
  logic [FAILED_QPS-1:0]   failed_valid_r;
  logic [QP_W-1:0]         failed_qp_r [FAILED_QPS];
  logic                    job_failed;
  logic                    done_failed;
  logic                    flush_take;
  logic                    flush_qp_held;
  logic                    flush_armed_r;
  logic [JOB_CNT_W:0]      flush_wait_r;

  // QP of the flush in progress, whose packets are dropped before they start
  logic                    job_flushed;
  logic                    done_flushed;
  logic                    seg_flush_busy;
  logic                    prep_drop;
  logic                    done_covered;
  logic                    covered_release;

  // Reports
  logic                    err_push;
  err_req_t                err_push_data;
  logic                    err_push_ready;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_count;
  logic                    loss_push_ready;
  local_loss_t             loss_push_data;
  logic [$clog2(LOSS_DEPTH+1)-1:0] loss_count;

  // Fill completions
  assign done_killed = kill_valid_r && (done_job_tag == kill_tag_r);
  assign done_drop   = done_valid && (done.err || done_killed || done_failed || done_covered);
  assign done_report = done_valid && done.err && !done_killed && !done_failed && !done_flushed
                       && !done_covered;

  // A resend's WR may be complete and its buffer gone, so the path manager
  // settles a bad resend against the QP's acknowledged PSN. It neither kills
  // its job nor fails the QP here, and each bad packet reports on its own.
  assign done_fail   = done_report && !done_retx;
  assign sent_data   = sent_valid && !sent_ack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_valid_r <= 1'b0;
      kill_tag_r   <= '0;
    end else if (done_fail) begin
      kill_valid_r <= 1'b1;
      kill_tag_r   <= done_job_tag;
    end else if (done_valid && !done_killed) begin
      kill_valid_r <= 1'b0;
    end
  end

  // Failed QPs. After a read error every job and packet of the QP is dropped
  // until the path manager's flush for it arrives, because jobs issued before
  // the QP went to ERROR can still be queued here. The flush is not taken while
  // a job of that QP waits at the input or the QP still has packets in the
  // segmenter or waiting for payload, so those are dropped first.
  always_comb begin
    job_failed  = 1'b0;
    done_failed = 1'b0;
    for (int f = 0; f < FAILED_QPS; f++) begin
      if (failed_valid_r[f] && (failed_qp_r[f] == i_job.qp)) begin
        job_failed = 1'b1;
      end
      if (failed_valid_r[f] && (failed_qp_r[f] == done_qp)) begin
        done_failed = 1'b1;
      end
    end
  end

  // Flush of any QP. From the cycle the request arrives until it is taken, the
  // QP's jobs are dropped at the input, its packets are dropped when their
  // payload completes, and its staged frames are never chosen and are released
  // one a cycle. Jobs already queued are still cut, because their reads are
  // promised to the filler, so the request counts the jobs queued when it came
  // and is held until they have left the queue, the segmenter is off the QP,
  // the QP owns no slot and no job of it waits at the input. The scheduler
  // issues no job of a QP in ERROR and holds at most one job in its output
  // register, which we see at our input, so none can arrive after the flush.
  assign job_flushed    = i_flush_valid && (i_job.qp == i_flush.qp);
  assign done_flushed   = i_flush_valid && (done_qp == i_flush.qp);
  assign seg_flush_busy = i_flush_valid && seg_busy && (seg_qp == i_flush.qp);
  assign flush_qp_held  = !flush_armed_r || (flush_wait_r != '0) || seg_flush_busy || flush_hit_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_armed_r <= 1'b0;
      flush_wait_r  <= '0;
    end else if (flush_take) begin
      flush_armed_r <= 1'b0;
    end else if (i_flush_valid && !flush_armed_r) begin
      flush_armed_r <= 1'b1;
      flush_wait_r  <= jobs - (JOB_CNT_W + 1)'(queue_pop);
    end else if (queue_pop && (flush_wait_r != '0)) begin
      flush_wait_r <= flush_wait_r - (JOB_CNT_W + 1)'(1);
    end
  end

  // Flush and job readies come from flops. Once a flush is no longer held it
  // stays so, because no job or packet of its QP can enter any more, so the
  // ready is decided a cycle ahead. A job waiting at the input is held
  // unchanged until taken, so one that is to be dropped can be taken in the
  // next cycle even while the read issuer is busy.
  assign flush_take      = i_flush_valid && flush_ready_r;
  assign o_flush_ready   = flush_ready_r;
  assign flush_ready_nxt = i_flush_valid && !flush_take && !flush_qp_held
                           && !(i_job_valid && job_flushed && !o_job_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_ready_r    <= 1'b0;
      job_drop_ready_r <= 1'b0;
    end else begin
      flush_ready_r    <= flush_ready_nxt;
      job_drop_ready_r <= i_job_valid && !o_job_ready && (job_failed || job_flushed);
    end
  end

  // A covered resend counts here whether or not its read failed
  assign covered_release = release_covered
                           || (done_valid && done_covered && !done_killed && !done_failed && !done_flushed);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_valid_r <= '0;
    end else begin
      logic placed;
      placed = 1'b0;
      for (int f = 0; f < FAILED_QPS; f++) begin
        if (flush_take && failed_valid_r[f] && (failed_qp_r[f] == i_flush.qp)) begin
          failed_valid_r[f] <= 1'b0;
        end
        if (done_fail && !placed && !failed_valid_r[f]) begin
          failed_valid_r[f] <= 1'b1;
          placed = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    logic placed;
    placed = 1'b0;
    for (int f = 0; f < FAILED_QPS; f++) begin
      if (done_fail && !placed && !failed_valid_r[f]) begin
        failed_qp_r[f] <= done_qp;
        placed = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_phase_r <= 1'b0;
    end else begin
      wr_phase_r <= !wr_phase_r;
    end
  end

  tsh_tx_slots u_slots (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_paused         (xoff_r),
    .i_pkt_valid      (pkt_valid),
    .i_pkt_slot       (pkt_slot),
    .i_pkt            (pkt),
    .i_slot_wait      (seg_slot_wait),
    .o_slot_avail     (slot_avail),
    .o_slot_free      (slot_free),
    .i_fill_slot      (fq_slot),
    .o_fill_desc      (fill_desc),
    .i_page_take      (page_take),
    .i_wait_page      (wait_page),
    .o_page_avail     (page_avail),
    .o_page_next      (page_next),
    .i_done_valid     (done_valid),
    .i_done           (done),
    .i_done_drop      (done_drop),
    .o_done_qp        (done_qp),
    .o_done_job_tag   (done_job_tag),
    .o_done_sq_idx    (done_sq_idx),
    .o_done_retx      (done_retx),
    .o_done_psn       (done_psn),
    .o_done_covered   (done_covered),
    .i_data_take      (data_take),
    .i_data_cancel    (data_cancel),
    .o_data_avail     (data_avail),
    .o_data_slot      (data_slot),
    .i_prep_slot      (prep_slot),
    .o_prep_desc      (prep_desc),
    .o_prep_pages     (prep_pages),
    .o_prep_crc       (prep_crc),
    .o_prep_drop      (prep_drop),
    .i_sent_data      (sent_data),
    .i_sent_slot      (sent_slot),
    .i_flush_valid    (i_flush_valid),
    .i_flush_qp       (i_flush.qp),
    .o_flush_hit      (flush_hit_any),
    .i_acked_valid    (i_acked_valid),
    .i_acked          (i_acked),
    .i_loss_ready     (loss_push_ready),
    .o_discard        (discard),
    .o_discard_qp     (loss_push_data.qp),
    .o_discard_psn    (loss_push_data.psn),
    .o_release_covered(release_covered),
    .o_uncommit       (uncommit),
    .o_used           (slots_used)
  );

  tsh_tx_read u_read (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_job_valid  (i_job_valid && running_r && !job_failed && !job_flushed),
    .o_job_ready  (read_job_ready),
    .i_job        (i_job),
    .o_ar_valid   (o_ar_valid),
    .i_ar_ready   (i_ar_ready),
    .o_ar         (o_ar),
    .i_read_done  (read_done),
    .i_uncommit   (uncommit),
    .o_queue_valid(queue_valid),
    .i_queue_pop  (queue_pop),
    .o_queue_entry(queue_entry),
    .o_jobs       (jobs),
    .o_busy       (read_busy),
    .o_reads_out  (reads_out),
    .o_committed  (committed)
  );

  tsh_tx_seg u_seg (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_queue_valid(queue_valid),
    .o_queue_pop  (queue_pop),
    .i_entry      (queue_entry),
    .i_slot_avail (slot_avail),
    .i_fill_room  (fq_ready),
    .i_slot       (slot_free),
    .o_pkt_valid  (pkt_valid),
    .o_pkt_slot   (pkt_slot),
    .o_pkt        (pkt),
    .o_slot_wait  (seg_slot_wait),
    .o_busy       (seg_busy),
    .o_qp         (seg_qp)
  );

  // Packets in issue order, waiting for their payload
  tsh_fifo #(
    .WIDTH(SLOT_IDX_W),
    .DEPTH(FILL_AHEAD)
  ) u_fill_queue (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(pkt_valid),
    .o_push_ready(fq_ready),
    .i_push_data (pkt_slot),
    .o_pop_valid (fq_valid),
    .i_pop_ready (fq_pop),
    .o_pop_data  (fq_slot),
    .o_count     (fq_count)
  );

  assign o_job_ready = (read_job_ready || job_drop_ready_r) && running_r;

  // The filler takes a packet only while every packet it holds could still
  // put its QP on the failed list, so a read error always finds an entry.
  always_comb begin
    failed_free = FILL_CNT_W'(FAILED_QPS);
    for (int f = 0; f < FAILED_QPS; f++) begin
      failed_free = failed_free - FILL_CNT_W'(failed_valid_r[f]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_held_r <= '0;
    end else begin
      fill_held_r <= fill_held_r + FILL_CNT_W'(fq_pop) - FILL_CNT_W'(done_valid);
    end
  end

  assign fill_hold = (err_count != '0) || (fill_held_r >= failed_free);

  tsh_tx_fill u_fill (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_pkt_valid (fq_valid),
    .o_pkt_pop   (fq_pop),
    .i_pkt_slot  (fq_slot),
    .i_pkt       (fill_desc),
    .i_hold      (fill_hold),
    .i_r_valid   (i_r_valid),
    .o_r_ready   (o_r_ready),
    .i_r         (i_r),
    .o_read_done (read_done),
    .i_page_avail(page_avail),
    .i_page      (page_next),
    .o_page_take (page_take),
    .o_wait_page (wait_page),
    .i_wr_phase  (wr_phase_r),
    .o_wr_en     (fill_wr_en),
    .o_wr_addr   (fill_wr_addr),
    .o_wr_data   (fill_wr_data),
    .o_done_valid(done_valid),
    .o_done      (done),
    .o_busy      (fill_busy)
  );

  // Staging: write and read cycles alternate, and the RAM is idle in reset
  assign stage_en = i_rst_n && (fill_wr_en || out_rd_en);

  tsh_ram_sp #(
    .WIDTH(LINE_W),
    .DEPTH(STAGE_LINES)
  ) u_stage (
    .i_clk  (i_clk),
    .i_en   (stage_en),
    .i_we   (fill_wr_en),
    .i_addr (fill_wr_en ? fill_wr_addr : out_rd_addr),
    .i_wdata(fill_wr_data),
    .o_rdata(stage_rdata)
  );

  // ACK frames wait in a skid register when their queue has no room, so the
  // port ready comes from a flop and a frame that finds room goes straight in.
  assign o_ack_ready = running_r && !ack_held_r;
  assign ack_valid   = ack_held_r || (i_ack_valid && o_ack_ready);
  assign ack_in      = ack_held_r ? ack_held_data_r : i_ack;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_held_r <= 1'b0;
    end else begin
      ack_held_r <= ack_valid && !ackq_ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ack_held_r) begin
      ack_held_data_r <= i_ack;
    end
  end

  // A frame that leaves its ACK queue gives its slot back to the acknowledgment unit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ack_free_valid <= 1'b0;
    end else begin
      o_ack_free_valid <= ack_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ack_pop) begin
      o_ack_free_prio <= ack_pop_prio;
    end
  end

  tsh_tx_ackq u_ackq (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_paused    (xoff_r),
    .i_ack_valid (ack_valid),
    .o_ack_ready (ackq_ready),
    .i_ack       (ack_in),
    .o_head_valid(ack_head_valid),
    .o_head      (ack_head),
    .i_pop       (ack_pop),
    .i_pop_prio  (ack_pop_prio),
    .o_empty     (ackq_empty)
  );

  tsh_tx_out u_out (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_cfg         (i_cfg),
    .i_routes      (i_routes),
    .i_paused      (xoff_r),
    .i_data_avail  (data_avail),
    .i_data_slot   (data_slot),
    .o_data_take   (data_take),
    .o_data_cancel (data_cancel),
    .o_prep_slot   (prep_slot),
    .i_prep_drop   (prep_drop),
    .i_prep_desc   (prep_desc),
    .i_prep_pages  (prep_pages),
    .i_prep_crc    (prep_crc),
    .i_ack_avail   (ack_head_valid),
    .i_ack         (ack_head),
    .o_ack_pop     (ack_pop),
    .o_ack_pop_prio(ack_pop_prio),
    .i_rd_phase    (!wr_phase_r),
    .o_rd_en       (out_rd_en),
    .o_rd_addr     (out_rd_addr),
    .i_rd_data     (stage_rdata),
    .o_tx_tvalid   (o_tx_tvalid),
    .i_tx_tready   (i_tx_tready),
    .o_tx_tdata    (o_tx_tdata),
    .o_tx_tkeep    (o_tx_tkeep),
    .o_tx_tlast    (o_tx_tlast),
    .o_sent_valid  (sent_valid),
    .o_sent_ack    (sent_ack),
    .o_sent_slot   (sent_slot),
    .o_sent_opcode (sent_opcode),
    .o_sent_retx   (sent_retx),
    .o_start       (frame_start),
    .o_start_prio  (frame_start_prio),
    .o_busy        (out_busy)
  );

  // Read errors and local losses
  assign err_push          = done_report;
  assign err_push_data.qp  = done_qp;
  assign err_push_data.status = ST_LOCAL_READ_ERR;
  assign err_push_data.has_idx = 1'b1;
  assign err_push_data.sq_idx = done_sq_idx;
  assign err_push_data.resend = done_retx;
  assign err_push_data.psn = done_psn;

  tsh_fifo #(
    .WIDTH($bits(err_req_t)),
    .DEPTH(ERR_DEPTH)
  ) u_err_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(err_push),
    .o_push_ready(err_push_ready),
    .i_push_data (err_push_data),
    .o_pop_valid (o_err_valid),
    .i_pop_ready (i_err_ready),
    .o_pop_data  (o_err),
    .o_count     (err_count)
  );

  assign loss_push_data.npkts = 8'd1;

  tsh_fifo #(
    .WIDTH($bits(local_loss_t)),
    .DEPTH(LOSS_DEPTH)
  ) u_loss_fifo (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push_valid(discard),
    .o_push_ready(loss_push_ready),
    .i_push_data (loss_push_data),
    .o_pop_valid (o_loss_valid),
    .i_pop_ready (i_loss_ready),
    .o_pop_data  (o_loss),
    .o_count     (loss_count)
  );

  // Counters, a cycle after their events, and idle
  cnt_vec_t cnt_nxt;
  cnt_vec_t cnt_r;

  always_comb begin
    cnt_nxt                      = '0;
    cnt_nxt[CNT_TX_FRAMES]       = sent_valid;
    cnt_nxt[CNT_TX_RETX_PKTS]    = sent_data && sent_retx;
    cnt_nxt[CNT_TX_LOCAL_LOSS]   = discard;
    cnt_nxt[CNT_ACK_SENT]        = sent_valid && sent_ack && (sent_opcode == OP_ACK);
    cnt_nxt[CNT_NAK_SENT]        = sent_valid && sent_ack && (sent_opcode == OP_NAK);
    cnt_nxt[CNT_TX_RETX_COVERED] = covered_release;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_r <= '0;
    end else begin
      cnt_r <= cnt_nxt;
    end
  end

  assign o_cnt = cnt_r;

  // Idle counts jobs, payload reads and staged frames, and not the ACK and
  // NAK frames queued for transmit, which a pause can hold indefinitely.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_idle <= 1'b0;
    end else begin
      o_idle <= !slots_used && !read_busy && !seg_busy && (reads_out == '0) && !fill_busy && !out_busy
                && (err_count == '0) && (loss_count == '0) && (fq_count == '0);
    end
  end

  // XOFF age per priority, for the start rule
  logic [NUM_PRIO-1:0][XOFF_AGE_W-1:0] xoff_age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff_age_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PRIO; p++) begin
        if (!i_xoff[p]) begin
          xoff_age_r[p] <= '0;
        end else if (xoff_age_r[p] != '1) begin
          xoff_age_r[p] <= xoff_age_r[p] + XOFF_AGE_W'(1);
        end
      end
    end
  end

  // Assertions
  a_read_tags : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    reads_out <= TAG_CNT_W'(PAYLOAD_READS));

  a_commit_cap : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    committed <= COMMIT_W'(COMMIT_CAP_BYTES));

  a_tx_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_tx_tvalid && !i_tx_tready) |=> (o_tx_tvalid && $stable(o_tx_tdata) && $stable(o_tx_tkeep)
                                        && $stable(o_tx_tlast)));

  a_xoff_start : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    frame_start |-> (xoff_age_r[frame_start_prio] <= XOFF_AGE_W'(XOFF_START_LIMIT)));

  a_err_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    err_push |-> err_push_ready);

  a_failed_room : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_fail |-> (failed_valid_r != '1));

  a_failed_one_entry : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_report |-> !done_failed);

  a_flush_released : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    flush_take |-> flush_armed_r && !flush_hit_any && !seg_flush_busy && (flush_wait_r == '0)
                   && !(i_job_valid && job_flushed));

  a_job_drop_ready : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_job_valid && job_drop_ready_r && !read_job_ready) |-> (job_failed || job_flushed));

  a_ack_held_stable : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (ack_held_r && !ackq_ready) |=> (ack_held_r && $stable(ack_held_data_r)));

  a_fill_held_bound : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    done_report |-> (fill_held_r <= failed_free));

  a_idle_outputs_quiet : assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_idle |-> !o_ar_valid && !o_tx_tvalid);

endmodule
