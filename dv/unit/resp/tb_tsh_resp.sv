// Responder test: a behavioural context store and MR table around the
// responder, and a reference model written from the PSN, region, slot and
// selective-recovery rules. Directed cases come first, then a random mix.
// Items, reports, errors, counters, written contexts, the bitmap read port
// and the held-immediate pool's count are compared with the model.
module tb_tsh_resp;
  import tsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int RANDOM_PACKETS = 3000;
  localparam int PSN_MOD = 1 << PSN_W;

  logic i_clk;
  logic i_rst_n;

  port_cfg_t   cfg;
  logic        desc_valid;
  logic        desc_ready;
  rx_desc_t    desc;
  logic        ctx_req_valid;
  logic        ctx_req_ready;
  ctx_req_t    ctx_req;
  logic        ctx_rsp_valid;
  ctx_t        ctx_rsp_data;
  logic        ctx_wr_valid;
  logic        ctx_wr_ready;
  ctx_wr_t     ctx_wr;
  logic        mr_rd_valid;
  logic [MR_W-1:0] mr_rd_idx;
  mr_t         mr_rd_data;
  logic        item_valid;
  logic        item_ready;
  place_item_t item;
  logic        report_valid;
  logic        report_ready;
  ack_report_t report;
  logic        bm_rd_valid;
  logic        bm_rd_ready;
  logic [BITMAP_IDX_W-1:0] bm_rd_idx;
  logic [BITMAP_W-1:0] bm_rd_data;
  logic        err_valid;
  logic        err_ready;
  err_req_t    err;
  logic        flush_valid;
  logic        flush_ready;
  err_req_t    flush;
  cnt_vec_t    cnt;

  tsh_resp u_dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cfg          (cfg),
    .i_desc_valid   (desc_valid),
    .o_desc_ready   (desc_ready),
    .i_desc         (desc),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(ctx_req_ready),
    .o_ctx_req      (ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data (ctx_rsp_data),
    .o_ctx_wr_valid (ctx_wr_valid),
    .i_ctx_wr_ready (ctx_wr_ready),
    .o_ctx_wr       (ctx_wr),
    .o_mr_rd_valid  (mr_rd_valid),
    .o_mr_rd_idx    (mr_rd_idx),
    .i_mr_rd_data   (mr_rd_data),
    .o_item_valid   (item_valid),
    .i_item_ready   (item_ready),
    .o_item         (item),
    .o_report_valid (report_valid),
    .i_report_ready (report_ready),
    .o_report       (report),
    .i_bm_rd_valid  (bm_rd_valid),
    .o_bm_rd_ready  (bm_rd_ready),
    .i_bm_rd_idx    (bm_rd_idx),
    .o_bm_rd_data   (bm_rd_data),
    .o_err_valid    (err_valid),
    .i_err_ready    (err_ready),
    .o_err          (err),
    .i_flush_valid  (flush_valid),
    .o_flush_ready  (flush_ready),
    .i_flush        (flush),
    .o_cnt          (cnt)
  );

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = !i_clk;
  end

  int     errors;
  longint cycle;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Behavioural context store and MR table
  ctx_t ctx_mem [NUM_QP];
  mr_t  mr_table [NUM_MR];

  int   rsp_countdown;
  logic [QP_W-1:0] rsp_qp;
  bit   lock_held;
  int   lock_age;

  always @(posedge i_clk) begin
    ctx_req_ready <= ($urandom_range(0, 99) < 70) && !lock_held;
    ctx_wr_ready  <= 1'b1;
  end

  always @(posedge i_clk) begin
    ctx_rsp_valid <= 1'b0;
    ctx_rsp_data  <= 'x;
    if (!i_rst_n) begin
      rsp_countdown <= -1;
      lock_held     <= 1'b0;
      lock_age      <= 0;
    end else begin
      if (ctx_req_valid && ctx_req_ready) begin
        if (!ctx_req.lock) begin
          $error("responder read without a lock");
          errors++;
        end
        rsp_countdown <= $urandom_range(1, 9);
        rsp_qp        <= ctx_req.qp;
        lock_held     <= 1'b1;
      end else if (rsp_countdown == 0) begin
        ctx_rsp_valid <= 1'b1;
        ctx_rsp_data  <= ctx_mem[rsp_qp];
        rsp_countdown <= -1;
        lock_age      <= 1;
      end else if (rsp_countdown > 0) begin
        rsp_countdown <= rsp_countdown - 1;
      end
      if (lock_age > 0) begin
        lock_age <= lock_age + 1;
        if (lock_age > 9) begin
          $error("lock on qp %0d held %0d cycles", rsp_qp, lock_age);
          errors++;
        end
      end
      if (ctx_wr_valid && ctx_wr_ready) begin
        if (!lock_held || ctx_wr.qp != rsp_qp) begin
          $error("write of qp %0d without its lock", ctx_wr.qp);
          errors++;
        end
        if (ctx_wr.mask != '0 && ctx_wr.mask != CTX_MASK_RESP) begin
          $error("write mask %h outside the responder group", ctx_wr.mask);
          errors++;
        end
        for (int b = 0; b < CTX_BYTES; b++) begin
          if (ctx_wr.mask[b]) begin
            ctx_mem[ctx_wr.qp][8*b+:8] = ctx_wr.data[8*b+:8];
          end
        end
        lock_held <= 1'b0;
        lock_age  <= 0;
        check_write(ctx_wr.qp, ctx_wr.mask != '0);
      end
    end
  end

  always @(posedge i_clk) begin
    mr_rd_data <= 'x;
    if (i_rst_n && mr_rd_valid) begin
      mr_rd_data <= mr_table[mr_rd_idx];
    end
  end

  // Reference model
  bit          m_rcv [longint];
  int          m_rcv_count [NUM_QP];
  logic [31:0] m_held_imm [longint];
  logic [31:0] m_held_len [longint];
  int          m_held_count [NUM_QP];
  int          m_held_total;
  int          m_pool_used;

  typedef struct {
    int          qp;
    bit          written;
    ctx_resp_t   resp_fields;
  } expect_write_t;

  place_item_t   expect_items [$];
  ack_report_t   expect_reports [$];
  err_req_t      expect_errs [$];
  expect_write_t expect_writes [$];
  int            cnt_expect [NUM_CNT];
  int            cnt_seen [NUM_CNT];

  function automatic longint key(int qp, int psn);
    return (longint'(qp) << PSN_W) | longint'(psn);
  endfunction

  function automatic int psn_wrap(longint value);
    return int'(value & (PSN_MOD - 1));
  endfunction

  function automatic bit region_ok(rx_desc_t d);
    mr_t    m;
    longint base;
    longint start;
    m     = mr_table[d.rkey[7:0]];
    base  = longint'(m.base);
    start = longint'(d.remote_addr);
    if (!m.valid || !m.write_enable || m.key_tag != d.rkey[31:8]) begin
      return 0;
    end
    if (d.remote_addr[63:48] != 0) begin
      return 0;
    end
    return (start >= base) && (start + longint'(d.length) <= base + longint'(m.length));
  endfunction

  function automatic place_item_t event_item(int qp, event_kind_e kind, int psn, logic [31:0] imm,
                                             logic [31:0] length, status_e status);
    place_item_t it;
    it                       = '0;
    it.is_event              = 1'b1;
    it.event_data.kind       = kind;
    it.event_data.qp         = QP_W'(qp);
    it.event_data.psn        = PSN_W'(psn);
    it.event_data.imm        = imm;
    it.event_data.msg_length = length;
    it.event_data.status     = status;
    return it;
  endfunction

  function automatic void model_packet(rx_desc_t d);
    int            qp;
    ctx_resp_t     r;
    qp_state_e     state;
    int            distance;
    bit            imm_last;
    bit            accept;
    bit            drop_item;
    report_kind_e  kind;
    bit            has_report;
    expect_write_t w;
    place_item_t   it;
    qp       = int'(d.qp);
    r        = ctx_mem[qp].resp;
    state    = ctx_mem[qp].db.state;
    distance     = psn_wrap(longint'(d.psn) - longint'(r.epsn));
    imm_last = (d.opcode == OP_WRITE_LAST_IMM) || (d.opcode == OP_WRITE_ONLY_IMM);
    accept   = 0;
    drop_item = 0;
    has_report = 1;
    kind     = RPT_DROP;

    if (state != QPS_RTR && state != QPS_RTS) begin
      has_report = 0;
      drop_item  = 1;
      cnt_expect[CNT_RX_DROP_QP_STATE]++;
    end else begin
      r.ack_path = d.path_idx;
      if (d.opcode == OP_PROBE) begin
        kind = RPT_PROBE;
      end else if ((distance >= PSN_MOD / 2) || (distance > 0 && distance < WINDOW && m_rcv.exists(key(qp, d.psn)))) begin
        kind      = RPT_DUPLICATE;
        drop_item = 1;
        cnt_expect[CNT_RX_DUPLICATE]++;
      end else if (distance == 0 || (distance < WINDOW && !ctx_mem[qp].cfg.gbn)) begin
        if (!region_ok(d)) begin
          kind      = RPT_NAK_ACCESS;
          drop_item = 1;
          expect_errs.push_back('{qp: QP_W'(qp), status: ST_REMOTE_ACCESS_ERR, default: '0});
        end else if (imm_last && r.rq_consumed == ctx_mem[qp].db.rq_posted) begin
          kind      = RPT_NAK_RNR;
          drop_item = 1;
        end else if (distance == 0) begin
          int epsn;
          accept = 1;
          kind   = RPT_ACCEPT;
          it          = '0;
          it.addr     = d.remote_addr[ADDR_W-1:0];
          it.length   = d.length;
          it.buf_beat = d.buf_beat;
          expect_items.push_back(it);
          if (imm_last) begin
            r.rq_consumed++;
            expect_items.push_back(event_item(qp, EV_RECV_CQE, int'(d.psn), d.imm, d.msg_length, ST_OK));
          end
          epsn = psn_wrap(longint'(d.psn) + 1);
          while (m_rcv.exists(key(qp, epsn))) begin
            m_rcv.delete(key(qp, epsn));
            m_rcv_count[qp]--;
            if (m_held_imm.exists(key(qp, epsn))) begin
              expect_items.push_back(event_item(qp, EV_RECV_CQE, epsn, m_held_imm[key(qp, epsn)],
                                                m_held_len[key(qp, epsn)], ST_OK));
              m_held_imm.delete(key(qp, epsn));
              m_held_len.delete(key(qp, epsn));
              m_held_count[qp]--;
              m_held_total--;
            end
            epsn = psn_wrap(longint'(epsn) + 1);
          end
          if (r.bitmap_valid && m_rcv_count[qp] == 0) begin
            r.bitmap_valid = 0;
            m_pool_used--;
          end
          r.epsn    = PSN_W'(epsn);
          r.nak_gap = 0;
          expect_items.push_back(event_item(qp, EV_PROGRESS, epsn, 0, 0, ST_OK));
        end else if (m_rcv_count[qp] == 0 && m_pool_used == NUM_BITMAPS) begin
          kind      = RPT_DROP;
          drop_item = 1;
          cnt_expect[CNT_RX_DROP_NO_BITMAP]++;
        end else if (imm_last && m_held_total == HELD_ENTRIES) begin
          kind      = RPT_DROP;
          drop_item = 1;
          cnt_expect[CNT_RX_DROP_NO_IMM]++;
        end else begin
          int top;
          accept = 1;
          top    = -1;
          for (int i = 1; i < WINDOW; i++) begin
            if (m_rcv.exists(key(qp, psn_wrap(longint'(r.epsn) + i)))) begin
              top = i;
            end
          end
          kind = (m_rcv_count[qp] == 0 || distance - 1 > top) ? RPT_NEW_GAP : RPT_ACCEPT;
          if (m_rcv_count[qp] == 0) begin
            m_pool_used++;
            r.bitmap_valid = 1;
          end
          m_rcv[key(qp, d.psn)] = 1;
          m_rcv_count[qp]++;
          if (imm_last) begin
            r.rq_consumed++;
            m_held_imm[key(qp, d.psn)] = d.imm;
            m_held_len[key(qp, d.psn)] = d.msg_length;
            m_held_count[qp]++;
            m_held_total++;
          end
          it          = '0;
          it.addr     = d.remote_addr[ADDR_W-1:0];
          it.length   = d.length;
          it.buf_beat = d.buf_beat;
          expect_items.push_back(it);
          // A write with no other event is followed by a placed event
          expect_items.push_back(event_item(qp, EV_PLACED, int'(d.psn), 0, 0, ST_OK));
        end
      end else if (r.nak_gap) begin
        kind      = RPT_DROP;
        drop_item = 1;
      end else begin
        kind      = RPT_NAK_SEQUENCE;
        drop_item = 1;
        r.nak_gap = 1;
      end
    end

    if (drop_item && d.length != 0) begin
      it          = '0;
      it.drop     = 1'b1;
      it.length   = d.length;
      it.buf_beat = d.buf_beat;
      expect_items.push_back(it);
    end
    if (has_report) begin
      ack_report_t rep;
      rep.qp       = d.qp;
      rep.kind     = kind;
      rep.psn      = d.psn;
      rep.epsn     = r.epsn;
      rep.path_idx = d.path_idx;
      rep.ecn      = d.ecn;
      expect_reports.push_back(rep);
    end
    w.qp          = qp;
    w.written     = has_report;
    w.resp_fields = r;
    expect_writes.push_back(w);
  endfunction

  // Written context compared with the model; bitmap read back like the acknowledgment unit
  int                  bitmap_checks;
  bit                  bm_pending;
  logic [BITMAP_IDX_W-1:0] bm_pending_idx;
  logic [BITMAP_W-1:0] bm_pending_expect;
  int                  bm_pending_qp;

  function automatic void check_write(int qp, bit written);
    expect_write_t w;
    ctx_resp_t     got;
    if (expect_writes.size() == 0) begin
      $error("context write of qp %0d not expected", qp);
      errors++;
      return;
    end
    w   = expect_writes.pop_front();
    got = ctx_mem[qp].resp;
    if (w.qp != qp || w.written != written) begin
      $error("write of qp %0d (written %0d), expected qp %0d (written %0d)", qp, written, w.qp, w.written);
      errors++;
    end else if (written && (got.epsn != w.resp_fields.epsn || got.rq_consumed != w.resp_fields.rq_consumed
                             || got.nak_gap != w.resp_fields.nak_gap || got.ack_path != w.resp_fields.ack_path
                             || got.bitmap_valid != w.resp_fields.bitmap_valid)) begin
      $error("qp %0d responder group %p, expected %p", qp, got, w.resp_fields);
      errors++;
    end
    if (written && got.bitmap_valid) begin
      bm_pending     = 1'b1;
      bm_pending_qp  = qp;
      bm_pending_idx = got.bitmap_idx;
      for (int i = 0; i < BITMAP_W; i++) begin
        bm_pending_expect[i] = m_rcv.exists(key(qp, psn_wrap(longint'(got.epsn) + i)));
      end
    end
  endfunction

  logic [BITMAP_W-1:0] bm_issued_expect;
  int                  bm_issued_qp;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      bm_rd_valid <= 1'b0;
      bm_pending  = 1'b0;
    end else if (bm_rd_valid && bm_rd_ready) begin
      bm_rd_valid <= 1'b0;
      fork
        begin
          int                  qp;
          logic [BITMAP_W-1:0] expect_bm;
          qp        = bm_issued_qp;
          expect_bm = bm_issued_expect;
          @(posedge i_clk);
          if (bm_rd_data !== expect_bm) begin
            $error("qp %0d bitmap %h, expected %h", qp, bm_rd_data, expect_bm);
            errors++;
          end
          bitmap_checks++;
        end
      join_none
    end else if (!bm_rd_valid && bm_pending) begin
      bm_rd_valid      <= 1'b1;
      bm_rd_idx        <= bm_pending_idx;
      bm_issued_expect <= bm_pending_expect;
      bm_issued_qp     <= bm_pending_qp;
      bm_pending       = 1'b0;
    end
  end

  // Output checkers
  always @(posedge i_clk) begin
    item_ready   <= ($urandom_range(0, 99) < 75);
    report_ready <= ($urandom_range(0, 99) < 75);
    err_ready    <= ($urandom_range(0, 99) < 75);
  end

  int items_seen;
  int reports_seen;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (item_valid && item_ready) begin
        if (expect_items.size() == 0) begin
          $error("unexpected item %p", item);
          errors++;
        end else begin
          if (item !== expect_items[0]) begin
            $error("item %p, expected %p", item, expect_items[0]);
            errors++;
          end
          void'(expect_items.pop_front());
        end
        items_seen++;
      end
      if (report_valid && report_ready) begin
        if (expect_reports.size() == 0) begin
          $error("unexpected report %p", report);
          errors++;
        end else begin
          if (report !== expect_reports[0]) begin
            $error("report %p, expected %p", report, expect_reports[0]);
            errors++;
          end
          void'(expect_reports.pop_front());
        end
        reports_seen++;
      end
      if (err_valid && err_ready) begin
        if (expect_errs.size() == 0) begin
          $error("unexpected error %p", err);
          errors++;
        end else begin
          if (err !== expect_errs[0]) begin
            $error("error %p, expected %p", err, expect_errs[0]);
            errors++;
          end
          void'(expect_errs.pop_front());
        end
      end
      for (int c = 0; c < NUM_CNT; c++) begin
        if (cnt[c] === 1'b1) begin
          cnt_seen[c]++;
        end
      end
    end
  end

  // Stimulus
  rx_desc_t pending [$];
  int       packets_sent;

  task automatic send(int qp, opcode_e opcode, int psn, int length = 256, int region = -1,
                      int path = 1);
    rx_desc_t d;
    int       m;
    m = (region >= 0) ? region : (qp % 200);
    d.qp          = QP_W'(qp);
    d.opcode      = opcode;
    d.path_idx    = PATH_W'(path);
    d.ecn         = $urandom_range(0, 1);
    d.psn         = PSN_W'(psn);
    d.remote_addr = 64'(mr_table[m].base) + 64'($urandom_range(0, 1024));
    d.rkey        = {mr_table[m].key_tag, 8'(m)};
    d.msg_length  = $urandom();
    d.imm         = $urandom();
    d.length      = (opcode == OP_PROBE) ? 13'd0 : 13'(length);
    d.buf_beat    = RXBUF_BEAT_W'($urandom());
    pending.push_back(d);
  endtask

  // Inputs change at the falling edge and ready is sampled there, so the
  // transfer at the next rising edge is known without a race.
  task automatic drive();
    while (pending.size() > 0) begin
      @(negedge i_clk);
      desc_valid = 1'b1;
      desc       = pending[0];
      #1;
      while (!desc_ready) begin
        @(negedge i_clk);
        #1;
      end
      @(posedge i_clk);
      model_packet(pending[0]);
      void'(pending.pop_front());
      packets_sent++;
      @(negedge i_clk);
      desc_valid = 1'b0;
      if ($urandom_range(0, 99) < 30) begin
        @(negedge i_clk);
      end
    end
  endtask

  // Without wait_idle the flush is offered at once, for example while a release streams
  task automatic do_flush(int qp, status_e status, bit wait_idle = 1'b1);
    expect_write_t w;
    @(posedge i_clk);
    while (wait_idle && u_dut.state_r != 0) begin
      @(posedge i_clk);
    end
    expect_items.push_back(event_item(qp, EV_QP_ERROR, int'(ctx_mem[qp].resp.epsn), 0, 0, status));
    w.qp                       = qp;
    w.written                  = 1'b1;
    w.resp_fields              = ctx_mem[qp].resp;
    w.resp_fields.bitmap_valid = 1'b0;
    expect_writes.push_back(w);
    if (m_rcv_count[qp] > 0) begin
      m_pool_used--;
    end
    foreach (m_rcv[k]) begin
      if ((k >> PSN_W) == qp) begin
        m_rcv.delete(k);
      end
    end
    foreach (m_held_imm[k]) begin
      if ((k >> PSN_W) == qp) begin
        m_held_imm.delete(k);
        m_held_len.delete(k);
      end
    end
    m_held_total    -= m_held_count[qp];
    m_rcv_count[qp]  = 0;
    m_held_count[qp] = 0;
    @(negedge i_clk);
    flush_valid  = 1'b1;
    flush.qp     = QP_W'(qp);
    flush.status = status;
    #1;
    while (!flush_ready) begin
      @(negedge i_clk);
      #1;
    end
    @(posedge i_clk);
    @(negedge i_clk);
    flush_valid = 1'b0;
  endtask

  task automatic wait_quiet();
    while (expect_items.size() > 0 || expect_reports.size() > 0 || expect_errs.size() > 0
           || expect_writes.size() > 0) begin
      @(posedge i_clk);
    end
    repeat (4) @(posedge i_clk);
    check_pool();
  endtask

  // Pool counts against the model once the responder is idle
  int pool_checks;

  function automatic void check_pool();
    pool_checks++;
    if (u_dut.u_held.o_used != m_held_total) begin
      $error("%0d held immediates in use, model %0d", u_dut.u_held.o_used, m_held_total);
      errors++;
    end
    if (u_dut.in_use_r != m_pool_used) begin
      $error("%0d bitmaps in use, model %0d", u_dut.in_use_r, m_pool_used);
      errors++;
    end
  endfunction

  // One write-with-immediate above the gap for each PSN in order, from first to first + count - 1
  task automatic send_imms(int qp, int first, int count);
    for (int p = 0; p < count; p++) begin
      send(qp, OP_WRITE_ONLY_IMM, psn_wrap(longint'(first) + p), 1024);
    end
  endtask

  // Cycles from the gap-filling packet's take to its EV_PROGRESS
  longint fill_start;
  longint fill_end;
  int     fill_qp;

  always @(posedge i_clk) begin
    if (desc_valid && desc_ready && int'(desc.qp) == fill_qp && fill_start < 0) begin
      fill_start = cycle;
    end
    if (item_valid && item_ready && item.is_event && item.event_data.kind == EV_PROGRESS
        && int'(item.event_data.qp) == fill_qp && fill_start >= 0) begin
      fill_end = cycle;
    end
  end

  function automatic void setup_qp(int qp, qp_state_e state, bit gbn, int epsn, int posted);
    ctx_mem[qp]                  = '0;
    ctx_mem[qp].db.state         = state;
    ctx_mem[qp].db.rq_posted     = RQ_CNT_W'(posted);
    ctx_mem[qp].cfg.gbn          = gbn;
    ctx_mem[qp].resp.epsn        = PSN_W'(epsn);
    ctx_mem[qp].resp.bitmap_idx  = BITMAP_IDX_W'($urandom());
  endfunction

  initial begin
    int psn;
    errors        = 0;
    cycle         = 0;
    m_pool_used   = 0;
    m_held_total  = 0;
    bitmap_checks = 0;
    pool_checks   = 0;
    fill_qp       = -1;
    items_seen    = 0;
    reports_seen  = 0;
    packets_sent  = 0;
    for (int c = 0; c < NUM_CNT; c++) begin
      cnt_expect[c] = 0;
      cnt_seen[c]   = 0;
    end
    cfg         = '0;
    desc_valid  = 1'b0;
    desc        = '0;
    flush_valid = 1'b0;
    flush       = '0;
    for (int q = 0; q < NUM_QP; q++) begin
      setup_qp(q, QPS_RTS, 1'b0, $urandom_range(0, PSN_MOD - 1), 4000);
      m_rcv_count[q]  = 0;
      m_held_count[q] = 0;
    end
    for (int m = 0; m < NUM_MR; m++) begin
      mr_table[m]              = '0;
      mr_table[m].base         = {16'h0001, 8'(m), 24'h000000};
      mr_table[m].length       = 32'h0001_0000;
      mr_table[m].key_tag      = 24'(32'h00A5_0000 + m);
      mr_table[m].write_enable = 1'b1;
      mr_table[m].valid        = 1'b1;
    end
    mr_table[30].valid = 1'b0;
    i_rst_n = 1'b0;
    repeat (4) @(posedge i_clk);
    if (desc_ready !== 1'b0 || bm_rd_ready !== 1'b0 || flush_ready !== 1'b0 || item_valid !== 1'b0) begin
      $error("ready or valid high in reset");
      errors++;
    end
    i_rst_n <= 1'b1;
    @(posedge i_clk);

    // In order, with a write-with-immediate at the end
    setup_qp(1, QPS_RTS, 1'b0, 100, 10);
    for (int p = 100; p < 109; p++) begin
      send(1, OP_WRITE_MIDDLE, p);
    end
    send(1, OP_WRITE_LAST_IMM, 109);
    drive();

    // Duplicates, before ePSN and far behind it
    send(1, OP_WRITE_MIDDLE, 105);
    send(1, OP_WRITE_MIDDLE, psn_wrap(110 - 5000));
    drive();

    // Out of order with held immediates, then the hole filled
    send(1, OP_WRITE_MIDDLE, 112);
    send(1, OP_WRITE_LAST_IMM, 113);
    send(1, OP_WRITE_MIDDLE, 113);
    send(1, OP_WRITE_LAST_IMM, 116);
    send(1, OP_WRITE_MIDDLE, 111);
    send(1, OP_WRITE_ONLY_IMM, 110);
    drive();
    wait_quiet();
    send(1, OP_WRITE_MIDDLE, 115);
    send(1, OP_WRITE_MIDDLE, 114);
    drive();

    // Go-back-N: one sequence NAK per gap
    setup_qp(2, QPS_RTS, 1'b1, 50, 10);
    send(2, OP_WRITE_FIRST, 50);
    send(2, OP_WRITE_MIDDLE, 52);
    send(2, OP_WRITE_MIDDLE, 53);
    send(2, OP_WRITE_MIDDLE, 51);
    send(2, OP_WRITE_MIDDLE, 53);
    send(2, OP_WRITE_MIDDLE, 54);
    send(2, OP_WRITE_MIDDLE, 52);
    drive();

    // Region failures: key, bounds, permission, validity
    setup_qp(3, QPS_RTS, 1'b0, 7, 10);
    mr_table[20].write_enable = 1'b0;
    mr_table[21].valid = 1'b0;
    send(3, OP_WRITE_MIDDLE, 7, 256, 20);
    send(3, OP_WRITE_MIDDLE, 7, 256, 21);
    begin
      rx_desc_t d;
      send(3, OP_WRITE_MIDDLE, 7);
      d = pending.pop_back();
      d.rkey[31:8] ^= 24'h1;
      pending.push_back(d);
      send(3, OP_WRITE_MIDDLE, 7);
      d = pending.pop_back();
      d.remote_addr = 64'(mr_table[3].base) + 64'h0000_FF80;
      d.length = 13'd256;
      pending.push_back(d);
      send(3, OP_WRITE_MIDDLE, 7);
      d = pending.pop_back();
      d.remote_addr = 64'(mr_table[3].base) - 64'd1;
      pending.push_back(d);
      send(3, OP_WRITE_MIDDLE, 7);
      d = pending.pop_back();
      d.remote_addr = 64'(mr_table[3].base) + 64'h0000_FF00;
      d.length = 13'd256;
      pending.push_back(d);
    end
    send(3, OP_WRITE_MIDDLE, 9, 256, 20);
    drive();
    wait_quiet();
    mr_table[20].write_enable = 1'b1;
    mr_table[21].valid = 1'b1;

    // RNR: no posted slot, then one posted
    setup_qp(4, QPS_RTS, 1'b0, 300, 0);
    send(4, OP_WRITE_ONLY_IMM, 300);
    send(4, OP_WRITE_ONLY_IMM, 302);
    drive();
    wait_quiet();
    ctx_mem[4].db.rq_posted = 2;
    send(4, OP_WRITE_ONLY_IMM, 300);
    send(4, OP_WRITE_ONLY_IMM, 302);
    send(4, OP_WRITE_ONLY_IMM, 303);
    send(4, OP_WRITE_ONLY_IMM, 301);
    drive();

    // PSN wrap
    setup_qp(5, QPS_RTS, 1'b0, PSN_MOD - 2, 10);
    send(5, OP_WRITE_FIRST, PSN_MOD - 2);
    send(5, OP_WRITE_MIDDLE, 0);
    send(5, OP_WRITE_LAST_IMM, 1);
    send(5, OP_WRITE_MIDDLE, PSN_MOD - 1);
    send(5, OP_WRITE_MIDDLE, PSN_MOD - 3);
    drive();

    // States, probes, beyond the window
    setup_qp(6, QPS_INIT, 1'b0, 0, 10);
    setup_qp(7, QPS_ERROR, 1'b0, 0, 10);
    setup_qp(8, QPS_RTR, 1'b0, 40, 10);
    send(6, OP_WRITE_MIDDLE, 0);
    send(7, OP_WRITE_MIDDLE, 0, 0);
    send(7, OP_PROBE, 0);
    send(8, OP_PROBE, 40);
    send(8, OP_WRITE_MIDDLE, 40 + 300);
    send(8, OP_WRITE_MIDDLE, 40 + 301);
    send(8, OP_WRITE_MIDDLE, 40 + 255);
    send(8, OP_WRITE_MIDDLE, 40);
    send(8, OP_WRITE_MIDDLE, 42, 0);
    drive();

    // More held immediates in one gap than the old store held, in mixed order
    setup_qp(9, QPS_RTS, 1'b0, 1000, 100);
    for (int p = 1; p <= 6; p++) begin
      send(9, OP_WRITE_ONLY_IMM, 1000 + 2 * p);
    end
    send(9, OP_WRITE_ONLY_IMM, 1011);
    send(9, OP_WRITE_ONLY_IMM, 1003);
    send(9, OP_WRITE_LAST_IMM, 1009);
    send(9, OP_WRITE_MIDDLE, 1001);
    send(9, OP_WRITE_ONLY_IMM, 1007);
    drive();
    wait_quiet();
    send(9, OP_WRITE_MIDDLE, 1000);
    send(9, OP_WRITE_MIDDLE, 1005);
    drive();
    wait_quiet();
    send(9, OP_WRITE_ONLY_IMM, 1010);
    drive();
    wait_quiet();

    // Gap fill: one loss, 100 write-with-immediates above it, then the resend
    setup_qp(11, QPS_RTS, 1'b0, PSN_MOD - 40, 400);
    send_imms(11, PSN_MOD - 39, 100);
    drive();
    wait_quiet();
    fill_qp    = 11;
    fill_start = -1;
    send(11, OP_WRITE_ONLY_IMM, PSN_MOD - 40, 1024);
    drive();
    wait_quiet();
    $display("resp: gap fill released 100 held completions, %0d cycles from the take to EV_PROGRESS",
             fill_end - fill_start);
    fill_qp = -1;

    // Pool exhausted across QPs: of 3 x 100 held, those past the pool are dropped
    // and counted, then every gap is filled and the dropped ones are resent in order
    for (int q = 20; q < 23; q++) begin
      setup_qp(q, QPS_RTS, 1'b0, 5000 * q, 400);
    end
    for (int q = 20; q < 23; q++) begin
      send_imms(q, 5000 * q + 1, 100);
    end
    drive();
    wait_quiet();

    // With the pool empty: no slot posted gives an RNR NAK, a slot gives the pool drop
    setup_qp(23, QPS_RTS, 1'b0, 7000, 0);
    setup_qp(24, QPS_RTS, 1'b0, 8000, 10);
    send(23, OP_WRITE_ONLY_IMM, 7002);
    send(24, OP_WRITE_ONLY_IMM, 8002);
    drive();
    wait_quiet();
    for (int q = 20; q < 23; q++) begin
      send(q, OP_WRITE_MIDDLE, 5000 * q);
    end
    drive();
    wait_quiet();
    for (int q = 20; q < 23; q++) begin
      send_imms(q, int'(ctx_mem[q].resp.epsn), 5000 * q + 101 - int'(ctx_mem[q].resp.epsn));
    end
    drive();
    wait_quiet();

    // A flush offered while a gap fill streams 40 held completions waits for the
    // stream, then clears the 19 entries above the second gap
    setup_qp(14, QPS_RTS, 1'b0, 600, 400);
    send_imms(14, 601, 40);
    send_imms(14, 642, 19);
    drive();
    wait_quiet();
    send(14, OP_WRITE_ONLY_IMM, 600);
    drive();
    while (!(u_dut.state_r == 7 && u_dut.held_busy)) begin
      @(posedge i_clk);
    end
    ctx_mem[14].db.state = QPS_ERROR;
    do_flush(14, ST_FLUSHED, 1'b0);
    wait_quiet();

    // Flush of a QP with many held entries, while another QP keeps its own
    setup_qp(12, QPS_RTS, 1'b0, 300, 400);
    setup_qp(13, QPS_RTS, 1'b0, 900, 400);
    send_imms(12, 301, 60);
    send_imms(13, 902, 30);
    drive();
    wait_quiet();
    ctx_mem[12].db.state = QPS_ERROR;
    do_flush(12, ST_FLUSHED);
    wait_quiet();
    send(13, OP_WRITE_ONLY_IMM, 901);
    send(13, OP_WRITE_ONLY_IMM, 900);
    drive();
    wait_quiet();

    // Pool exhausted: 70 QPs each open a gap
    wait_quiet();
    for (int q = 100; q < 170; q++) begin
      setup_qp(q, QPS_RTS, 1'b0, 5, 10);
      send(q, OP_WRITE_MIDDLE, 8);
    end
    drive();
    wait_quiet();
    for (int q = 100; q < 170; q++) begin
      send(q, OP_WRITE_MIDDLE, 5);
      send(q, OP_WRITE_MIDDLE, 6);
      send(q, OP_WRITE_MIDDLE, 7);
    end
    drive();

    // Flush of a QP holding a bitmap and immediates
    setup_qp(10, QPS_RTS, 1'b0, 70, 10);
    send(10, OP_WRITE_LAST_IMM, 72);
    send(10, OP_WRITE_MIDDLE, 74);
    drive();
    wait_quiet();
    ctx_mem[10].db.state = QPS_ERROR;
    do_flush(10, ST_REMOTE_ACCESS_ERR);
    send(10, OP_WRITE_MIDDLE, 70);
    drive();
    wait_quiet();

    // Random mix on a few QPs near their ePSN
    for (int q = 200; q < 216; q++) begin
      setup_qp(q, QPS_RTS, (q % 4) == 0, (q < 204) ? PSN_MOD - 20 : $urandom_range(0, PSN_MOD - 1),
               $urandom_range(0, 40));
    end
    for (int n = 0; n < RANDOM_PACKETS; n++) begin
      int      q;
      int      pick;
      opcode_e op;
      q    = $urandom_range(200, 215);
      pick = $urandom_range(0, 99);
      if (pick < 50) begin
        psn = int'(ctx_mem[q].resp.epsn);
      end else if (pick < 85) begin
        psn = psn_wrap(longint'(ctx_mem[q].resp.epsn) + $urandom_range(1, 12));
      end else if (pick < 95) begin
        psn = psn_wrap(longint'(ctx_mem[q].resp.epsn) - $urandom_range(1, 5));
      end else begin
        psn = psn_wrap(longint'(ctx_mem[q].resp.epsn) + $urandom_range(250, 260));
      end
      case ($urandom_range(0, 9))
        0: op = OP_PROBE;
        1, 2: op = OP_WRITE_LAST_IMM;
        3: op = OP_WRITE_ONLY_IMM;
        default: op = opcode_e'($urandom_range(0, 3));
      endcase
      send(q, op, psn, $urandom_range(0, 4096), ($urandom_range(0, 49) == 0) ? 30 : -1,
           $urandom_range(0, 3));
      // The driver sends one at a time, so the model sees each context as written
      drive();
      if ($urandom_range(0, 3) == 0) begin
        wait_quiet();
        if ($urandom_range(0, 49) == 0) begin
          ctx_mem[q].db.rq_posted += RQ_CNT_W'(8);
        end
      end
    end
    wait_quiet();

    for (int c = 0; c < NUM_CNT; c++) begin
      if (cnt_seen[c] != cnt_expect[c]) begin
        $error("counter %s: %0d pulses, expected %0d", counter_e'(c), cnt_seen[c], cnt_expect[c]);
        errors++;
      end
    end
    check_pool();
    $display("resp: %0d packets, %0d items, %0d reports, %0d bitmap reads, %0d pool counts checked",
             packets_sent, items_seen, reports_seen, bitmap_checks, pool_checks);
    if (errors == 0 && bitmap_checks > 50 && pool_checks > 20 && cnt_expect[CNT_RX_DROP_NO_BITMAP] > 0
        && cnt_expect[CNT_RX_DROP_NO_IMM] > 40) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
