// Completion unit test: release against B counts, SLVERR attribution (also
// for 16 QPs failing at once), CQE bytes, ring index and phase, QP-error CQE
// behind a gap fill's completions, flush-done on write responses, CQE bursts
// and the CQE rate at 1.5 us of write latency.
module tb_tsh_cmpl;
  import tsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int QUIET_CYCLES = 200;
  localparam int CQE_ERROR_WRITE = 6;
  localparam int MANY_FAILED = 16;
  localparam logic [QP_W-1:0] QP_MANY = 10'd100;

  localparam logic [QP_W-1:0] QP_A = 10'd5;
  localparam logic [QP_W-1:0] QP_B = 10'd9;
  localparam logic [QP_W-1:0] QP_C = 10'd700;
  localparam logic [QP_W-1:0] QP_D = 10'd300;
  localparam logic [CQ_W-1:0] CQ_RECV = 4'd1;
  localparam logic [CQ_W-1:0] CQ_SEND = 4'd2;
  localparam logic [CQ_W-1:0] CQ_OTHER = 4'd3;
  localparam logic [CQ_W-1:0] CQ_RATE_RECV = 4'd4;
  localparam logic [CQ_W-1:0] CQ_RATE_SEND = 4'd5;
  localparam logic [CQ_W-1:0] CQ_BIG = 4'd6;
  localparam logic [CQ_W-1:0] CQ_TINY = 4'd7;
  localparam logic [QP_W-1:0] QP_E = 10'd600;
  localparam logic [QP_W-1:0] QP_T = 10'd601;
  localparam logic [QP_W-1:0] QP_RATE = 10'd400;
  localparam logic [QP_W-1:0] QP_FILL = 10'd800;
  localparam logic [QP_W-1:0] QP_FLUSHED = 10'd900;
  localparam int FILL_HELD = 20;
  localparam int MANY_FLUSHED = 20;
  localparam int RATE_QPS = 64;
  localparam int RATE_PACKETS = 600;
  localparam int RATE_INTERVAL = 19;
  localparam int RATE_WARMUP = 2000;
  localparam int WRITE_LATENCY = 720;
  localparam real CLOCK_MHZ = 480.0;
  localparam real TARGET_MPS = 22.0;
  localparam int BURST_ENTRIES = 16;

  typedef logic [7:0] cqe_bytes_t [CQE_BYTES];

  typedef struct {
    logic [ADDR_W-1:0] addr;
    cqe_bytes_t        bytes;
  } cqe_exp_t;

  typedef struct {
    logic [QP_W-1:0]  qp;
    logic [PSN_W-1:0] psn;
    logic [15:0]      stamp;
  } ackpsn_exp_t;

  logic clk;
  logic rst_n;
  int   cycle;
  int   errors;
  int   checks;
  int unsigned rng;

  // DUT signals
  port_cfg_t               cfg;
  cq_cfg_t [NUM_CQ-1:0]    cq_cfg;
  logic [NUM_CQ-1:0][15:0] cq_pi;
  logic                    event_valid;
  logic                    event_ready;
  stamped_event_t          ev;
  logic                    b_valid;
  logic [1:0]              b_resp;
  logic                    send_valid;
  logic                    send_ready;
  send_cmpl_t              send;
  logic                    ctx_req_valid;
  logic                    ctx_req_ready;
  ctx_req_t                ctx_req;
  logic                    ctx_rsp_valid;
  ctx_t                    ctx_rsp_data;
  logic                    ctx_wr_valid;
  logic                    ctx_wr_ready;
  ctx_wr_t                 ctx_wr;
  logic                    aw_valid;
  logic                    aw_ready;
  mem_a_t                  aw;
  logic                    w_valid;
  logic                    w_ready;
  mem_w_t                  w;
  logic                    cqe_b_valid;
  logic [1:0]              cqe_b_resp;
  logic                    cqe_done_valid;
  cqe_done_t               cqe_done;
  logic                    ackpsn_valid;
  logic                    ackpsn_ready;
  ackpsn_update_t          ackpsn;
  logic                    nak_valid;
  logic                    nak_ready;
  ack_report_t             nak;
  logic                    err_valid;
  logic                    err_ready;
  err_req_t                err;
  logic                    flush_valid;
  logic                    flush_ready;
  err_req_t                flush;
  cnt_vec_t                cnt;
  int                      ctx_errors;

  tsh_cmpl u_dut (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_cfg(cfg),
    .i_cq_cfg(cq_cfg),
    .o_cq_pi(cq_pi),
    .i_event_valid(event_valid),
    .o_event_ready(event_ready),
    .i_event(ev),
    .i_b_valid(b_valid),
    .i_b_resp(b_resp),
    .i_send_cmpl_valid(send_valid),
    .o_send_cmpl_ready(send_ready),
    .i_send_cmpl(send),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .o_aw_valid(aw_valid),
    .i_aw_ready(aw_ready),
    .o_aw(aw),
    .o_w_valid(w_valid),
    .i_w_ready(w_ready),
    .o_w(w),
    .i_cqe_b_valid(cqe_b_valid),
    .i_cqe_b_resp(cqe_b_resp),
    .o_cqe_done_valid(cqe_done_valid),
    .o_cqe_done(cqe_done),
    .o_ackpsn_valid(ackpsn_valid),
    .i_ackpsn_ready(ackpsn_ready),
    .o_ackpsn(ackpsn),
    .o_nak_valid(nak_valid),
    .i_nak_ready(nak_ready),
    .o_nak(nak),
    .o_err_valid(err_valid),
    .i_err_ready(err_ready),
    .o_err(err),
    .i_flush_valid(flush_valid),
    .o_flush_ready(flush_ready),
    .i_flush(flush),
    .o_cnt(cnt)
  );

  tb_ctx_model #(
    .ALLOWED_MASK(CTX_MASK_CMPL),
    .SEED(7)
  ) u_ctx (
    .i_clk(clk),
    .i_rst_n(rst_n),
    .i_req_valid(ctx_req_valid),
    .o_req_ready(ctx_req_ready),
    .i_req(ctx_req),
    .o_rsp_valid(ctx_rsp_valid),
    .o_rsp_data(ctx_rsp_data),
    .i_wr_valid(ctx_wr_valid),
    .o_wr_ready(ctx_wr_ready),
    .i_wr(ctx_wr),
    .o_errors(ctx_errors)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic int unsigned urand();
    rng = rng * 1664525 + 1013904223;
    return rng >> 8;
  endfunction

  task automatic fail(input string msg);
    $error("%s", msg);
    errors++;
  endtask

  task automatic check(input logic ok, input string msg);
    checks++;
    if (!ok) begin
      fail(msg);
    end
  endtask

  // Reference state
  logic [ADDR_W-1:0] cq_base_addr [NUM_CQ];
  int                cq_log [NUM_CQ];
  int                exp_pi [NUM_CQ];
  cqe_exp_t          exp_cqe [NUM_CQ][$];
  ackpsn_exp_t       exp_ackpsn [$];
  logic [QP_W-1:0]   nak_qp_exp = QP_B;
  logic [QP_W-1:0]   exp_nak [$];
  logic              err_hold;
  err_req_t          exp_err [$];
  int                b_sent;
  int                activity;
  int                ackpsn_merged;

  function automatic cqe_bytes_t make_cqe(input logic [31:0] imm, input logic [31:0] length,
                                          input logic [15:0] sq_idx, input logic [QP_W-1:0] qp,
                                          input logic [7:0] opcode, input logic [7:0] status,
                                          input logic [PSN_W-1:0] psn, input logic phase);
    cqe_bytes_t bytes;
    for (int i = 0; i < CQE_BYTES; i++) begin
      bytes[i] = 8'h00;
    end
    for (int i = 0; i < 4; i++) begin
      bytes[i]     = imm[8*i+:8];
      bytes[4 + i] = length[8*i+:8];
    end
    bytes[8]  = sq_idx[7:0];
    bytes[9]  = sq_idx[15:8];
    bytes[10] = qp[7:0];
    bytes[11] = {6'b0, qp[9:8]};
    bytes[12] = opcode;
    bytes[13] = status;
    bytes[16] = psn[7:0];
    bytes[17] = psn[15:8];
    bytes[18] = psn[23:16];
    bytes[31] = {7'b0, phase};
    return bytes;
  endfunction

  // Predict one CQE on a CQ: slot = pi mod size, phase flips every pass
  task automatic expect_cqe(input logic [CQ_W-1:0] cq, input logic [31:0] imm, input logic [31:0] length,
                            input logic [15:0] sq_idx, input logic [QP_W-1:0] qp, input logic [7:0] opcode,
                            input logic [7:0] status, input logic [PSN_W-1:0] psn);
    cqe_exp_t e;
    int slot;
    int pass;
    slot = exp_pi[cq] % (1 << cq_log[cq]);
    pass = exp_pi[cq] / (1 << cq_log[cq]);
    e.addr = cq_base_addr[cq] + ADDR_W'(slot * CQE_BYTES);
    e.bytes = make_cqe(imm, length, sq_idx, qp, opcode, status, psn, (pass % 2) == 0);
    exp_cqe[cq].push_back(e);
    exp_pi[cq]++;
  endtask

  // Stimulus drivers
  task automatic push_event(input event_kind_e kind, input logic [QP_W-1:0] qp, input logic [PSN_W-1:0] psn,
                            input logic [31:0] imm, input logic [31:0] length, input status_e status,
                            input logic [15:0] stamp);
    @(negedge clk);
    ev.stamp = stamp;
    ev.event_data.kind = kind;
    ev.event_data.qp = qp;
    ev.event_data.psn = psn;
    ev.event_data.imm = imm;
    ev.event_data.msg_length = length;
    ev.event_data.status = status;
    event_valid = 1'b1;
    #1;
    while (!event_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    event_valid = 1'b0;
  endtask

  task automatic send_bs(input int count, input int slverr_at);
    for (int i = 0; i < count; i++) begin
      repeat (1 + urand() % 6) @(negedge clk);
      b_valid = 1'b1;
      b_resp = ((b_sent + 1) == slverr_at) ? AXI_SLVERR : AXI_OKAY;
      @(negedge clk);
      b_sent++;
      b_valid = 1'b0;
      b_resp = AXI_OKAY;
    end
  endtask

  task automatic push_send(input logic [QP_W-1:0] qp, input logic [15:0] sq_idx, input logic imm,
                           input status_e status);
    @(negedge clk);
    send.qp = qp;
    send.sq_idx = sq_idx;
    send.imm = imm;
    send.status = status;
    send_valid = 1'b1;
    #1;
    while (!send_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    send_valid = 1'b0;
  endtask

  task automatic push_flush(input logic [QP_W-1:0] qp, input status_e status);
    @(negedge clk);
    flush.qp = qp;
    flush.status = status;
    flush_valid = 1'b1;
    #1;
    while (!flush_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    flush_valid = 1'b0;
  endtask

  task automatic wait_quiet();
    int idle;
    idle = 0;
    while (idle < QUIET_CYCLES) begin
      @(posedge clk);
      idle = (activity == 0) ? idle + 1 : 0;
    end
  endtask

  task automatic check_drained(input string phase);
    for (int c = 0; c < NUM_CQ; c++) begin
      check(exp_cqe[c].size() == 0, $sformatf("%s: %0d CQEs missing on CQ %0d", phase, exp_cqe[c].size(), c));
      exp_cqe[c].delete();
    end
    check(exp_ackpsn.size() == 0, $sformatf("%s: %0d ackPSN updates missing", phase, exp_ackpsn.size()));
    exp_ackpsn.delete();
    check(exp_err.size() == 0, $sformatf("%s: %0d error reports missing", phase, exp_err.size()));
    exp_err.delete();
  endtask

  task automatic set_qp(input logic [QP_W-1:0] qp, input qp_state_e state, input logic [CQ_W-1:0] recv_cq,
                        input logic [CQ_W-1:0] send_cq);
    ctx_t c;
    c = '0;
    c.db.state = state;
    c.db.err_cqe_reserved = 1'b1;
    c.cfg.recv_cq = recv_cq;
    c.cfg.send_cq = send_cq;
    u_ctx.mem[qp] = c;
  endtask

  // Memory side of CQE writes: bursts of up to 8 beats, each half beat with
  // its 32 strobes set holding one entry. B responses return in burst order.
  typedef struct {
    logic [CQ_W-1:0] cq;
    int              count;
    logic            error;
  } burst_t;

  mem_a_t  aw_q [$];
  mem_w_t  w_q [$];
  int      bresp_due [$];
  logic [1:0] bresp_val [$];
  burst_t  issued [$];
  burst_t  answered [$];
  int      bursts;
  int      cqe_writes;
  int      done_seen;
  int      done_cqes;
  int      done_errors;
  int      last_error_count;
  int      cnt_seen;
  int      slverr_burst;
  int      b_latency;
  logic    mem_fast;
  logic    aw_hold;
  int      sizes [$];
  int      outstanding;
  int      peak_outstanding;
  int      cqes_on [NUM_CQ];

  // CQEs of each QP formed and still without a write response, the QP of
  // every entry of each burst in flight, and the QPs and entry count of the
  // burst whose write response is on the bus
  typedef logic [QP_W-1:0] burst_qps_t [BURST_ENTRIES];
  burst_qps_t issued_qps [$];
  burst_qps_t entry_qps;
  burst_qps_t b_qps;
  int         b_count;
  int         cqe_open [NUM_QP];
  int         done_checked;
  logic       done_full_seen;

  function automatic int cq_of_addr(input logic [ADDR_W-1:0] addr);
    for (int c = 0; c < NUM_CQ; c++) begin
      if (cq_log[c] > 0 && addr >= cq_base_addr[c]
          && addr < cq_base_addr[c] + ADDR_W'(CQE_BYTES << cq_log[c])) begin
        return c;
      end
    end
    return -1;
  endfunction

  // One burst: strobes, bounds, and every entry against the next expected
  // entry of its CQ
  task automatic take_burst(input mem_a_t a);
    mem_w_t d;
    int beats;
    int c;
    int count;
    logic [ADDR_W-1:0] entry_addr;
    logic [ADDR_W-1:0] next_addr;
    beats = int'(a.len) + 1;
    c = cq_of_addr(a.addr);
    count = 0;
    check(beats <= 8, $sformatf("CQE burst of %0d beats", beats));
    check(a.addr[5:0] == 6'd0, $sformatf("CQE burst address %h is not 64-byte aligned", a.addr));
    check(int'(a.addr[11:0]) + 64 * beats <= 4096, $sformatf("CQE burst at %h of %0d beats crosses 4 KB", a.addr, beats));
    if (c < 0) begin
      fail($sformatf("CQE burst outside every CQ at %h", a.addr));
    end else begin
      check(a.addr + ADDR_W'(64 * beats) <= cq_base_addr[c] + ADDR_W'(CQE_BYTES << cq_log[c]),
            $sformatf("CQE burst at %h of %0d beats runs past the end of CQ %0d", a.addr, beats, c));
    end
    for (int beat = 0; beat < beats; beat++) begin
      d = w_q.pop_front();
      check(d.last == (beat == beats - 1), $sformatf("WLAST %0d on beat %0d of %0d", d.last, beat, beats));
      for (int half = 0; half < 2; half++) begin
        logic [CQE_BYTES-1:0] strb;
        strb = d.strb[CQE_BYTES*half+:CQE_BYTES];
        check(strb == '0 || strb == '1, $sformatf("CQE strobes %h cover part of an entry", d.strb));
        if (strb == '1) begin
          entry_addr = a.addr + ADDR_W'(64 * beat + CQE_BYTES * half);
          if (count > 0) begin
            check(entry_addr == next_addr, $sformatf("CQE burst at %h skips the entry at %h", a.addr, next_addr));
          end else begin
            check(beat == 0, $sformatf("CQE burst at %h starts with an empty beat", a.addr));
          end
          next_addr = entry_addr + ADDR_W'(CQE_BYTES);
          entry_qps[count] = {d.data[8*(CQE_BYTES*half+11)+:2], d.data[8*(CQE_BYTES*half+10)+:8]};
          count++;
          if (c >= 0 && exp_cqe[c].size() == 0) begin
            fail($sformatf("unexpected CQE on CQ %0d at %h", c, entry_addr));
          end else if (c >= 0) begin
            cqe_exp_t e;
            e = exp_cqe[c].pop_front();
            check(entry_addr == e.addr, $sformatf("CQ %0d: CQE at %h, expected at %h", c, entry_addr, e.addr));
            for (int i = 0; i < CQE_BYTES; i++) begin
              check(d.data[8*(CQE_BYTES*half+i)+:8] == e.bytes[i],
                    $sformatf("CQ %0d: CQE byte %0d is %h, expected %h", c, i,
                              d.data[8*(CQE_BYTES*half+i)+:8], e.bytes[i]));
            end
          end
        end else if (count > 0) begin
          check(beat == beats - 1 && half == 1, $sformatf("CQE burst at %h has a gap inside", a.addr));
        end
      end
    end
    check(count > 0, $sformatf("CQE burst at %h holds no entry", a.addr));
    bursts++;
    cqe_writes += count;
    sizes.push_back(count);
    if (c >= 0) cqes_on[c] += count;
    issued.push_back('{cq: 4'(c), count: count, error: bursts == slverr_burst});
    issued_qps.push_back(entry_qps);
    bresp_due.push_back(cycle + (b_latency > 0 ? b_latency : 3 + int'(urand() % 20)));
    bresp_val.push_back((bursts == slverr_burst) ? AXI_SLVERR : AXI_OKAY);
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      cqe_b_valid <= 1'b0;
    end else begin
      aw_ready <= !aw_hold && (mem_fast || (urand() % 3) != 0);
      w_ready <= mem_fast || (urand() % 3) != 0;
      if (aw_valid && aw_ready) begin
        aw_q.push_back(aw);
        outstanding++;
        if (outstanding > peak_outstanding) peak_outstanding = outstanding;
      end
      if (w_valid && w_ready) w_q.push_back(w);

      if (aw_q.size() > 0 && w_q.size() > int'(aw_q[0].len)) begin
        take_burst(aw_q.pop_front());
      end

      // B responses in order, one burst each
      cqe_b_valid <= 1'b0;
      if (bresp_due.size() > 0 && bresp_due[0] <= cycle) begin
        void'(bresp_due.pop_front());
        cqe_b_valid <= 1'b1;
        cqe_b_resp <= bresp_val.pop_front();
        answered.push_back(issued.pop_front());
        // Copy the head, then drop it: an array assignment from pop_front()
        // may pop once per element
        b_qps <= issued_qps[0];
        b_count <= answered[$].count;
        void'(issued_qps.pop_front());
        outstanding--;
      end
    end
  end

  // A flush is done only once every CQE of its QP has had its write response.
  // All counts of CQEs in flight change here, on the edge where the unit
  // takes the CQE or its write response, before the write-back is checked.
  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.push_cqe_r) begin
        cqe_open[u_dut.push_cqe_entry_r[80+:QP_W]]++;
      end
      if (cqe_b_valid) begin
        for (int i = 0; i < b_count; i++) cqe_open[b_qps[i]]--;
      end
      if (ctx_wr_valid && ctx_wr_ready && ctx_wr.mask[CTX_CMPL_LO] && ctx_wr.data.cmpl.flush_done) begin
        done_checked++;
        check(cqe_open[ctx_wr.qp] == 0, $sformatf("flush of QP %0d done with %0d of its CQEs unanswered", ctx_wr.qp,
                                                  cqe_open[ctx_wr.qp]));
      end
      if (!u_dut.done_push_ready) begin
        done_full_seen = 1'b1;
      end
    end
  end

  // Completion reports come after their B response, one a burst
  always @(posedge clk) begin
    if (rst_n && cqe_done_valid) begin
      done_seen++;
      if (answered.size() == 0) begin
        fail("CQE report with no burst answered");
      end else begin
        burst_t e;
        e = answered.pop_front();
        done_cqes += int'(cqe_done.count);
        if (cqe_done.error) begin
          done_errors++;
          last_error_count = int'(cqe_done.count);
        end
        check(cqe_done.cq == e.cq && int'(cqe_done.count) == e.count && cqe_done.error == e.error,
              $sformatf("CQE report {cq %0d, count %0d, error %0d}, expected {%0d, %0d, %0d}", cqe_done.cq,
                        cqe_done.count, cqe_done.error, e.cq, e.count, e.error));
      end
    end
    if (rst_n && cnt[CNT_CQE_WRITTEN]) begin
      cnt_seen++;
    end
  end

  // ackPSN, NAK and error outputs with random backpressure
  always @(posedge clk) begin
    if (!rst_n) begin
      ackpsn_ready <= 1'b0;
      nak_ready <= 1'b0;
      err_ready <= 1'b0;
    end else begin
      // A run of progress events of one QP under one lock sends only its last
      // ackPSN, so an update may pass over earlier ones of the same QP
      if (ackpsn_valid && ackpsn_ready) begin
        while (exp_ackpsn.size() > 1 && exp_ackpsn[0].qp == ackpsn.qp && exp_ackpsn[0].psn != ackpsn.ack_psn
               && exp_ackpsn[1].qp == ackpsn.qp) begin
          void'(exp_ackpsn.pop_front());
          ackpsn_merged++;
        end
        if (exp_ackpsn.size() == 0) begin
          fail($sformatf("unexpected ackPSN update qp %0d psn %0d", ackpsn.qp, ackpsn.ack_psn));
        end else begin
          ackpsn_exp_t e;
          e = exp_ackpsn.pop_front();
          check(ackpsn.qp == e.qp && ackpsn.ack_psn == e.psn,
                $sformatf("ackPSN update {%0d, %0d}, expected {%0d, %0d}", ackpsn.qp, ackpsn.ack_psn, e.qp, e.psn));
          check(b_sent >= int'(e.stamp), $sformatf("ackPSN %0d released with %0d B responses, stamp %0d",
                                                    e.psn, b_sent, e.stamp));
        end
      end
      // NAKs and error requests of different QPs may come in any order
      if (nak_valid && nak_ready) begin
        int at;
        at = -1;
        foreach (exp_nak[i]) begin
          if (at < 0 && exp_nak[i] == nak.qp) at = i;
        end
        if (at >= 0) begin
          exp_nak.delete(at);
          check(nak.kind == RPT_NAK_REMOTE_OP, $sformatf("NAK kind %0d for qp %0d", nak.kind, nak.qp));
        end else begin
          check(nak.kind == RPT_NAK_REMOTE_OP && nak.qp == nak_qp_exp,
                $sformatf("NAK kind %0d qp %0d, expected qp %0d", nak.kind, nak.qp, nak_qp_exp));
        end
      end
      if (err_valid && err_ready) begin
        int at;
        at = -1;
        foreach (exp_err[i]) begin
          if (at < 0 && exp_err[i] == err) at = i;
        end
        if (at < 0) begin
          fail($sformatf("unexpected error request {%0d, %0d}", err.qp, err.status));
        end else begin
          exp_err.delete(at);
        end
      end
      ackpsn_ready <= mem_fast || (urand() % 4) != 0;
      nak_ready <= (urand() % 2) != 0;
      err_ready <= !err_hold && ((urand() % 2) != 0);
    end
  end

  int nak_count;
  always @(posedge clk) begin
    if (rst_n && nak_valid && nak_ready) nak_count++;
  end

  // Any handshake or open work counts as activity
  always_comb begin
    activity = int'(aw_valid) + int'(w_valid) + int'(ackpsn_valid) + int'(nak_valid) + int'(err_valid)
             + int'(ctx_req_valid) + int'(ctx_wr_valid) + aw_q.size() + w_q.size() + bresp_due.size();
  end

  // Outputs stay quiet in reset
  always @(posedge clk) begin
    if (!rst_n && cycle > 1) begin
      check(!(aw_valid || w_valid || ackpsn_valid || nak_valid || err_valid || ctx_req_valid || ctx_wr_valid
              || cqe_done_valid || event_ready || send_ready || flush_ready),
            "an output is active in reset");
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // Burst sizes that the gather rules give when the entries of cqs reach the
  // writer while its address register is held. A group closes at a change of
  // CQ, at entry 0 of a ring, at a 4 KB boundary and at 8 beats.
  function automatic void plan_bursts(input int cqs [$], ref int plan [$]);
    int pi [NUM_CQ];
    int count;
    int start_odd;
    int group_cq;
    for (int c = 0; c < NUM_CQ; c++) begin
      pi[c] = exp_pi[c];
    end
    plan.delete();
    count = 0;
    start_odd = 0;
    group_cq = -1;
    foreach (cqs[i]) begin
      int c;
      int index;
      logic [ADDR_W-1:0] addr;
      c = cqs[i];
      index = pi[c] % (1 << cq_log[c]);
      addr = cq_base_addr[c] + ADDR_W'(index * CQE_BYTES);
      if (c != group_cq || index == 0 || addr[11:0] == 12'd0 || start_odd + count >= BURST_ENTRIES) begin
        if (count > 0) plan.push_back(count);
        count = 0;
        start_odd = index % 2;
        group_cq = c;
      end
      count++;
      pi[c]++;
    end
    if (count > 0) plan.push_back(count);
  endfunction

  function automatic string list_text(input int values [$]);
    string text;
    text = "";
    foreach (values[i]) text = {text, $sformatf(" %0d", values[i])};
    return text;
  endfunction

  // Receive completions of qps, one each, gathered behind a held address. A
  // first CQE of another CQ takes the address register, so that every CQE of
  // the batch finds it held.
  int serial;
  task automatic held_batch(input logic [QP_W-1:0] batch [$], input string name);
    logic [QP_W-1:0] qps [$];
    int cqs [$];
    int plan [$];
    logic same;
    qps = batch;
    qps.push_front((batch[0] == QP_E) ? QP_T : QP_E);
    cqs.delete();
    foreach (qps[i]) cqs.push_back(int'(u_ctx.mem[qps[i]].cfg.recv_cq));
    plan_bursts(cqs, plan);
    sizes.delete();
    aw_hold = 1'b1;
    foreach (qps[i]) begin
      serial++;
      expect_cqe(4'(cqs[i]), 32'hC0DE_0000 + 32'(serial), 32'(64 * serial), 16'd0, qps[i], CQE_WRITE_IMM_RECV, ST_OK,
                 24'(serial));
      push_event(EV_RECV_CQE, qps[i], 24'(serial), 32'hC0DE_0000 + 32'(serial), 32'(64 * serial), ST_OK,
                 16'(b_sent));
    end
    repeat (100 + 8 * qps.size()) @(posedge clk);
    aw_hold = 1'b0;
    wait_quiet();
    same = (sizes.size() == plan.size());
    foreach (plan[i]) begin
      if (same && sizes[i] != plan[i]) same = 1'b0;
    end
    check(same, $sformatf("%s: bursts of%s entries, expected%s", name, list_text(sizes), list_text(plan)));
    check_drained(name);
  endtask

  task automatic expect_progress(input logic [QP_W-1:0] qp, input logic [PSN_W-1:0] psn, input logic [15:0] stamp);
    ackpsn_exp_t e;
    e.qp = qp;
    e.psn = psn;
    e.stamp = stamp;
    exp_ackpsn.push_back(e);
  endtask

  initial begin
    ctx_t c;
    rng = 32'h1234_5678;
    cycle = 0;
    errors = 0;
    checks = 0;
    b_sent = 0;
    cqe_writes = 0;
    bursts = 0;
    done_seen = 0;
    done_cqes = 0;
    done_errors = 0;
    last_error_count = 0;
    slverr_burst = CQE_ERROR_WRITE;
    b_latency = 0;
    mem_fast = 1'b0;
    aw_hold = 1'b0;
    outstanding = 0;
    peak_outstanding = 0;
    serial = 0;
    ackpsn_merged = 0;
    for (int c = 0; c < NUM_CQ; c++) cqes_on[c] = 0;
    for (int q = 0; q < NUM_QP; q++) cqe_open[q] = 0;
    done_checked = 0;
    done_full_seen = 1'b0;
    cnt_seen = 0;
    nak_count = 0;
    err_hold = 1'b0;
    rst_n = 1'b0;
    event_valid = 1'b0;
    b_valid = 1'b0;
    b_resp = AXI_OKAY;
    send_valid = 1'b0;
    flush_valid = 1'b0;
    ev = '0;
    send = '0;
    flush = '0;
    cfg = '0;
    cq_cfg = '0;

    // CQs: 4 receive entries (the ring wraps in the test), 8 send entries
    for (int q = 0; q < NUM_CQ; q++) begin
      cq_log[q] = 0;
      exp_pi[q] = 0;
    end
    cq_base_addr[CQ_RECV] = 48'h12_3456_7840;
    cq_log[CQ_RECV] = 2;
    cq_base_addr[CQ_SEND] = 48'h00_FFFF_FF80;
    cq_log[CQ_SEND] = 3;
    cq_base_addr[CQ_OTHER] = 48'h7F_0000_0000;
    cq_log[CQ_OTHER] = 4;
    cq_base_addr[CQ_RATE_RECV] = 48'h20_0000_0000;
    cq_log[CQ_RATE_RECV] = 12;
    cq_base_addr[CQ_RATE_SEND] = 48'h21_0000_0040;
    cq_log[CQ_RATE_SEND] = 12;
    cq_base_addr[CQ_BIG] = 48'h55_0000_00C0;
    cq_log[CQ_BIG] = 8;
    cq_base_addr[CQ_TINY] = 48'h66_0000_0FC0;
    cq_log[CQ_TINY] = 1;
    for (int q = 1; q <= 7; q++) begin
      cq_cfg[q].base = cq_base_addr[q][47:6];
      cq_cfg[q].log_size = 4'(cq_log[q]);
      cq_cfg[q].valid = 1'b1;
    end

    repeat (8) @(posedge clk);
    set_qp(QP_A, QPS_RTS, CQ_RECV, CQ_SEND);
    set_qp(QP_B, QPS_RTS, CQ_OTHER, CQ_SEND);
    set_qp(QP_C, QPS_RTR, CQ_OTHER, CQ_SEND);
    rst_n = 1'b1;
    @(posedge clk);

    // Phase 1: release waits for the B count
    push_event(EV_PROGRESS, QP_A, 24'd100, 32'd0, 32'd0, ST_OK, 16'd2);
    push_event(EV_PROGRESS, QP_A, 24'd101, 32'd0, 32'd0, ST_OK, 16'd3);
    push_event(EV_RECV_CQE, QP_A, 24'd101, 32'hA5A5_0001, 32'd8192, ST_OK, 16'd3);
    push_event(EV_PROGRESS, QP_A, 24'd102, 32'd0, 32'd0, ST_OK, 16'd6);
    repeat (100) @(posedge clk);
    check(exp_ackpsn.size() == 0 && exp_cqe[CQ_RECV].size() == 0, "setup");
    check(u_ctx.reads == 0, "an event was released before any B response");
    expect_progress(QP_A, 24'd100, 16'd2);
    expect_progress(QP_A, 24'd101, 16'd3);
    expect_cqe(CQ_RECV, 32'hA5A5_0001, 32'd8192, 16'd0, QP_A, CQE_WRITE_IMM_RECV, ST_OK, 24'd101);
    expect_progress(QP_A, 24'd102, 16'd6);
    send_bs(6, 0);
    wait_quiet();
    check_drained("in-order release");
    check(u_ctx.mem[QP_A].cmpl.ack_psn == 24'd102, "ackPSN in the context");

    // Phase 2: SLVERR on B 9 belongs to the first event stamped 9 or later (QP B)
    push_event(EV_PROGRESS, QP_A, 24'd103, 32'd0, 32'd0, ST_OK, 16'd8);
    push_event(EV_PROGRESS, QP_B, 24'd500, 32'd0, 32'd0, ST_OK, 16'd10);
    push_event(EV_RECV_CQE, QP_B, 24'd500, 32'h0000_0B0B, 32'd100, ST_OK, 16'd10);
    push_event(EV_PROGRESS, QP_A, 24'd104, 32'd0, 32'd0, ST_OK, 16'd11);
    push_event(EV_PROGRESS, QP_B, 24'd501, 32'd0, 32'd0, ST_OK, 16'd12);
    push_event(EV_RECV_CQE, QP_A, 24'd104, 32'h5A01_0002, 32'd4096, ST_OK, 16'd12);
    expect_progress(QP_A, 24'd103, 16'd8);
    expect_progress(QP_A, 24'd104, 16'd11);
    expect_cqe(CQ_RECV, 32'h5A01_0002, 32'd4096, 16'd0, QP_A, CQE_WRITE_IMM_RECV, ST_OK, 24'd104);
    exp_err.push_back('{qp: QP_B, status: ST_REMOTE_OP_ERR, default: '0});
    // B 10 also fails: same write, so no second report
    send_bs(2, 0);
    send_bs(1, 9);
    send_bs(1, 10);
    send_bs(2, 0);
    wait_quiet();
    check_drained("SLVERR");
    check(nak_count == 1, $sformatf("%0d NAKs for one failed write", nak_count));
    check(u_ctx.mem[QP_B].cmpl.ack_psn == 24'd0, "failed QP's progress was applied");

    // Phase 2b: an out-of-order write carries only a placed event. It reads no
    // context, and an SLVERR on its write is charged to its own QP (D), not to
    // the QP of the next event (A).
    begin
      int reads_before;
      int naks_before;
      int base;
      set_qp(QP_D, QPS_RTS, CQ_OTHER, CQ_SEND);
      reads_before = u_ctx.reads;
      push_event(EV_PLACED, QP_D, 24'd40, 32'd0, 32'd0, ST_OK, 16'(b_sent + 1));
      send_bs(1, 0);
      wait_quiet();
      check(u_ctx.reads == reads_before, "a placed event read the context");
      check_drained("placed event");

      base = b_sent;
      naks_before = nak_count;
      nak_qp_exp = QP_D;
      push_event(EV_PLACED, QP_D, 24'd42, 32'd0, 32'd0, ST_OK, 16'(base + 2));
      push_event(EV_PROGRESS, QP_A, 24'd105, 32'd0, 32'd0, ST_OK, 16'(base + 3));
      push_event(EV_PROGRESS, QP_D, 24'd41, 32'd0, 32'd0, ST_OK, 16'(base + 3));
      expect_progress(QP_A, 24'd105, 16'(base + 3));
      exp_err.push_back('{qp: QP_D, status: ST_REMOTE_OP_ERR, default: '0});
      send_bs(3, base + 2);
      wait_quiet();
      check_drained("SLVERR on a placed write");
      check(nak_count == naks_before + 1, $sformatf("%0d NAKs for the placed write", nak_count - naks_before));
      check(u_ctx.mem[QP_A].cmpl.ack_psn == 24'd105, "QP A progress after the placed write's SLVERR");
      check(u_ctx.mem[QP_D].cmpl.ack_psn == 24'd0, "progress of QP D applied after its write failed");
    end

    // Phase 2c: 16 QPs each have a write followed by a write-with-immediate,
    // and all 16 writes get SLVERR within a microsecond. No QP may complete
    // the immediate or move ackPSN after its own write failed. The path
    // manager takes no error request until every event has left, because in
    // the engine its flush can wait on our event queue.
    begin
      int base;
      int naks_before;
      int waited;
      base = b_sent;
      naks_before = nak_count;
      err_hold = 1'b1;
      for (int i = 0; i < MANY_FAILED; i++) begin
        set_qp(QP_MANY + QP_W'(i), QPS_RTS, CQ_OTHER, CQ_SEND);
        exp_err.push_back('{qp: QP_MANY + QP_W'(i), status: ST_REMOTE_OP_ERR, default: '0});
        exp_nak.push_back(QP_MANY + QP_W'(i));
      end
      fork
        begin
          for (int i = 0; i < MANY_FAILED; i++) begin
            push_event(EV_PROGRESS, QP_MANY + QP_W'(i), 24'd1, 32'd0, 32'd0, ST_OK, 16'(base + i + 1));
          end
          for (int i = 0; i < MANY_FAILED; i++) begin
            push_event(EV_RECV_CQE, QP_MANY + QP_W'(i), 24'd1, 32'h1600 + 32'(i), 32'd4096, ST_OK,
                       16'(base + MANY_FAILED + i + 1));
            push_event(EV_PROGRESS, QP_MANY + QP_W'(i), 24'd2, 32'd0, 32'd0, ST_OK,
                       16'(base + MANY_FAILED + i + 1));
          end
        end
        begin
          repeat (20) @(negedge clk);
          for (int i = 0; i < 2 * MANY_FAILED; i++) begin
            repeat (1 + urand() % 3) @(negedge clk);
            b_valid = 1'b1;
            b_resp = (i < MANY_FAILED) ? AXI_SLVERR : AXI_OKAY;
            @(negedge clk);
            b_sent++;
            b_valid = 1'b0;
            b_resp = AXI_OKAY;
          end
        end
      join
      waited = 0;
      while ((u_dut.ev_valid || u_dut.state_r != u_dut.ST_IDLE) && waited < 5000) begin
        @(posedge clk);
        waited++;
      end
      check(!u_dut.ev_valid, "events stuck behind error requests that the path manager had not taken");
      err_hold = 1'b0;
      wait_quiet();
      check_drained("16 QPs failed at once");
      check(nak_count == naks_before + MANY_FAILED,
            $sformatf("%0d NAKs for %0d failed QPs", nak_count - naks_before, MANY_FAILED));
      check(exp_nak.size() == 0, $sformatf("%0d NAKs missing", exp_nak.size()));
      for (int i = 0; i < MANY_FAILED; i++) begin
        check(u_ctx.mem[QP_MANY + QP_W'(i)].cmpl.ack_psn == 24'd0,
              $sformatf("ackPSN of failed QP %0d moved", QP_MANY + QP_W'(i)));
        check(u_ctx.mem[QP_MANY + QP_W'(i)].cmpl.place_failed,
              $sformatf("failed QP %0d is not marked in its context", QP_MANY + QP_W'(i)));
      end
    end

    // Phase 3: send completions
    expect_cqe(CQ_SEND, 32'd0, 32'd0, 16'd0, QP_A, CQE_WRITE_SENT, ST_OK, 24'd0);
    expect_cqe(CQ_SEND, 32'd0, 32'd0, 16'd1, QP_A, CQE_WRITE_IMM_SENT, ST_OK, 24'd0);
    expect_cqe(CQ_SEND, 32'd0, 32'd0, 16'hFFFF, QP_A, CQE_WRITE_SENT, ST_LOCAL_READ_ERR, 24'd0);
    push_send(QP_A, 16'd0, 1'b0, ST_OK);
    push_send(QP_A, 16'd1, 1'b1, ST_OK);
    push_send(QP_A, 16'hFFFF, 1'b0, ST_LOCAL_READ_ERR);
    wait_quiet();
    check_drained("send completions");

    // Phase 4: the receive ring wraps and the phase flips
    for (int i = 0; i < 5; i++) begin
      expect_cqe(CQ_RECV, 32'(i + 1), 32'(1000 * i), 16'd0, QP_A, CQE_WRITE_IMM_RECV, ST_OK, 24'(200 + i));
      push_event(EV_RECV_CQE, QP_A, 24'(200 + i), 32'(i + 1), 32'(1000 * i), ST_OK, 16'(b_sent));
    end
    wait_quiet();
    check_drained("ring wrap");
    check(cq_pi[CQ_RECV] == 16'(exp_pi[CQ_RECV]), "receive CQ producer index");

    // Phase 5: responder error then flush, one QP-error CQE
    c = u_ctx.mem[QP_C];
    c.db.state = QPS_ERROR;
    u_ctx.mem[QP_C] = c;
    expect_cqe(CQ_OTHER, 32'd0, 32'd0, 16'd0, QP_C, CQE_QP_ERROR, ST_REMOTE_ACCESS_ERR, 24'd0);
    push_event(EV_QP_ERROR, QP_C, 24'd0, 32'd0, 32'd0, ST_REMOTE_ACCESS_ERR, 16'(b_sent));
    wait_quiet();
    push_flush(QP_C, ST_REMOTE_ACCESS_ERR);
    wait_quiet();
    check_drained("responder error");
    check(u_ctx.mem[QP_C].cmpl.flush_done && u_ctx.mem[QP_C].cmpl.err_cqe_used, "flush done after error CQE");

    // Phase 6: flush waits for the in-flight list to drain and for the posted
    // WRs that never started (SQ index 9 here) to be completed
    c = u_ctx.mem[QP_B];
    c.db.state = QPS_ERROR;
    c.db.sq_pi = 16'd10;
    c.inflight.nonempty = 1'b1;
    c.inflight.sq_done = 16'd8;
    u_ctx.mem[QP_B] = c;
    expect_cqe(CQ_OTHER, 32'd0, 32'd0, 16'd0, QP_B, CQE_QP_ERROR, ST_REMOTE_OP_ERR, 24'd0);
    push_flush(QP_B, ST_REMOTE_OP_ERR);
    wait_quiet();
    check(!u_ctx.mem[QP_B].cmpl.flush_done, "flush done before the responder's flush event");
    // The responder answers every flush with the QP's last event
    push_event(EV_QP_ERROR, QP_B, 24'd0, 32'd0, 32'd0, ST_REMOTE_OP_ERR, 16'(b_sent));
    wait_quiet();
    check(!u_ctx.mem[QP_B].cmpl.flush_done, "flush done with WRs still in flight");
    expect_cqe(CQ_SEND, 32'd0, 32'd0, 16'd7, QP_B, CQE_WRITE_IMM_SENT, ST_FLUSHED, 24'd0);
    push_send(QP_B, 16'd7, 1'b1, ST_FLUSHED);
    wait_quiet();
    check(!u_ctx.mem[QP_B].cmpl.flush_done, "flush done before the in-flight list emptied");
    c = u_ctx.mem[QP_B];
    c.inflight.nonempty = 1'b0;
    c.inflight.sq_done = 16'd9;
    u_ctx.mem[QP_B] = c;
    expect_cqe(CQ_SEND, 32'd0, 32'd0, 16'd8, QP_B, CQE_WRITE_SENT, ST_FLUSHED, 24'd0);
    push_send(QP_B, 16'd8, 1'b0, ST_FLUSHED);
    wait_quiet();
    check(!u_ctx.mem[QP_B].cmpl.flush_done, "flush done before the unstarted WR was completed");
    c = u_ctx.mem[QP_B];
    c.inflight.sq_done = 16'd10;
    u_ctx.mem[QP_B] = c;
    expect_cqe(CQ_SEND, 32'd0, 32'd0, 16'd9, QP_B, CQE_WRITE_SENT, ST_FLUSHED, 24'd0);
    push_send(QP_B, 16'd9, 1'b0, ST_FLUSHED);
    wait_quiet();
    check_drained("flush");
    check(u_ctx.mem[QP_B].cmpl.flush_done, "flush not done after the last send completion");

    // Phase 6b: firmware moves a QP to ERROR while a gap fill releases 20 held
    // completions. The unit takes its flush at once, the completions still wait
    // for their B, and the responder's flush event comes after them. The QP
    // error CQE must follow every released completion.
    begin
      int base;
      base = b_sent;
      set_qp(QP_FILL, QPS_RTR, CQ_OTHER, CQ_SEND);
      for (int i = 0; i < FILL_HELD; i++) begin
        expect_cqe(CQ_OTHER, 32'hF111_0000 + 32'(i), 32'd512, 16'd0, QP_FILL, CQE_WRITE_IMM_RECV, ST_OK, 24'(300 + i));
        push_event(EV_RECV_CQE, QP_FILL, 24'(300 + i), 32'hF111_0000 + 32'(i), 32'd512, ST_OK, 16'(base + 1));
      end
      expect_progress(QP_FILL, 24'(300 + FILL_HELD), 16'(base + 1));
      push_event(EV_PROGRESS, QP_FILL, 24'(300 + FILL_HELD), 32'd0, 32'd0, ST_OK, 16'(base + 1));
      c = u_ctx.mem[QP_FILL];
      c.db.state = QPS_ERROR;
      u_ctx.mem[QP_FILL] = c;
      push_flush(QP_FILL, ST_FLUSHED);
      repeat (50) @(posedge clk);
      check(!u_ctx.mem[QP_FILL].cmpl.err_cqe_used, "QP error CQE formed from the flush, ahead of the gap fill");
      expect_cqe(CQ_OTHER, 32'd0, 32'd0, 16'd0, QP_FILL, CQE_QP_ERROR, ST_FLUSHED, 24'd0);
      push_event(EV_QP_ERROR, QP_FILL, 24'(300 + FILL_HELD), 32'd0, 32'd0, ST_FLUSHED, 16'(base + 1));
      send_bs(1, 0);
      wait_quiet();
      check_drained("flush during a gap fill");
      check(u_ctx.mem[QP_FILL].cmpl.flush_done, "flush not done after a gap fill");
    end

    // Phase 6c: the same with the filling write failing. Its completions are
    // discarded, and the QP error CQE still comes from the flush event.
    begin
      int base;
      int naks_before;
      base = b_sent;
      naks_before = nak_count;
      nak_qp_exp = QP_FILL;
      set_qp(QP_FILL, QPS_RTR, CQ_OTHER, CQ_SEND);
      for (int i = 0; i < 4; i++) begin
        push_event(EV_RECV_CQE, QP_FILL, 24'(400 + i), 32'hF222_0000 + 32'(i), 32'd512, ST_OK, 16'(base + 1));
      end
      exp_err.push_back('{qp: QP_FILL, status: ST_REMOTE_OP_ERR, default: '0});
      c = u_ctx.mem[QP_FILL];
      c.db.state = QPS_ERROR;
      u_ctx.mem[QP_FILL] = c;
      push_flush(QP_FILL, ST_REMOTE_OP_ERR);
      expect_cqe(CQ_OTHER, 32'd0, 32'd0, 16'd0, QP_FILL, CQE_QP_ERROR, ST_REMOTE_OP_ERR, 24'd0);
      push_event(EV_QP_ERROR, QP_FILL, 24'd400, 32'd0, 32'd0, ST_REMOTE_OP_ERR, 16'(base + 1));
      send_bs(1, base + 1);
      wait_quiet();
      check_drained("flush during a failed gap fill");
      check(nak_count == naks_before + 1, $sformatf("%0d NAKs for the failed fill", nak_count - naks_before));
      check(u_ctx.mem[QP_FILL].cmpl.flush_done, "flush not done after a failed gap fill");
    end

    // Phase 6d: flush done waits for the write response of the burst holding
    // the QP error CQE, here an error response, which still counts
    begin
      int errors_before;
      int waited;
      errors_before = done_errors;
      b_latency = 1500;
      slverr_burst = bursts + 1;
      set_qp(QP_FILL, QPS_ERROR, CQ_OTHER, CQ_SEND);
      expect_cqe(CQ_OTHER, 32'd0, 32'd0, 16'd0, QP_FILL, CQE_QP_ERROR, ST_RETRY_EXCEEDED, 24'd0);
      push_flush(QP_FILL, ST_RETRY_EXCEEDED);
      push_event(EV_QP_ERROR, QP_FILL, 24'd0, 32'd0, 32'd0, ST_RETRY_EXCEEDED, 16'(b_sent));
      waited = 0;
      while (bresp_due.size() == 0 && waited < 1000) begin
        @(posedge clk);
        waited++;
      end
      check(bresp_due.size() == 1, "the QP error CQE was not written");
      repeat (1000) @(posedge clk);
      check(u_ctx.mem[QP_FILL].cmpl.err_cqe_used && !u_ctx.mem[QP_FILL].cmpl.flush_done,
            "flush done before the write response of the QP error CQE");
      wait_quiet();
      check_drained("flush done on a write response");
      check(done_errors == errors_before + 1, "no error response on the QP error CQE's burst");
      check(u_ctx.mem[QP_FILL].cmpl.flush_done, "flush not done after an error response to its QP error CQE");
      b_latency = 0;
    end

    // Phase 6e: 20 flushes within one write latency fill the done queue. The
    // sequencer waits, the partial bursts still leave, and every flush ends.
    begin
      b_latency = WRITE_LATENCY;
      for (int i = 0; i < MANY_FLUSHED; i++) begin
        set_qp(QP_FLUSHED + QP_W'(i), QPS_ERROR, CQ_OTHER, CQ_SEND);
      end
      fork
        for (int i = 0; i < MANY_FLUSHED; i++) begin
          push_flush(QP_FLUSHED + QP_W'(i), ST_FLUSHED);
        end
        for (int i = 0; i < MANY_FLUSHED; i++) begin
          expect_cqe(CQ_OTHER, 32'd0, 32'd0, 16'd0, QP_FLUSHED + QP_W'(i), CQE_QP_ERROR, ST_FLUSHED, 24'd0);
          push_event(EV_QP_ERROR, QP_FLUSHED + QP_W'(i), 24'd0, 32'd0, 32'd0, ST_FLUSHED, 16'(b_sent));
        end
      join
      wait_quiet();
      check_drained("done queue full");
      check(done_full_seen, "the done queue never filled");
      for (int i = 0; i < MANY_FLUSHED; i++) begin
        check(u_ctx.mem[QP_FLUSHED + QP_W'(i)].cmpl.flush_done, $sformatf("flush of QP %0d not done",
                                                                         QP_FLUSHED + QP_W'(i)));
      end
      b_latency = 0;
    end

    // Phase 7: a QP in RESET is left alone
    c = '0;
    u_ctx.mem[10'd33] = c;
    push_event(EV_PROGRESS, 10'd33, 24'd77, 32'd0, 32'd0, ST_OK, 16'(b_sent));
    wait_quiet();
    check(u_ctx.mem[10'd33] == c, "context of a QP in RESET changed");

    // Phase 8: bursts of 1 to 17 entries on a 256-entry ring that has a 4 KB
    // boundary at entries 122 and 250, then more until the ring wraps
    set_qp(QP_E, QPS_RTS, CQ_BIG, CQ_SEND);
    set_qp(QP_T, QPS_RTS, CQ_TINY, CQ_SEND);
    for (int n = 1; n <= BURST_ENTRIES + 1; n++) begin
      logic [QP_W-1:0] qps [$];
      qps.delete();
      for (int i = 0; i < n; i++) qps.push_back(QP_E);
      held_batch(qps, $sformatf("burst of %0d", n));
    end
    for (int k = 0; k < 7; k++) begin
      logic [QP_W-1:0] qps [$];
      qps.delete();
      for (int i = 0; i < BURST_ENTRIES + 1; i++) qps.push_back(QP_E);
      held_batch(qps, "bursts across the 4 KB boundary and the ring end");
    end
    check(exp_pi[CQ_BIG] > (1 << cq_log[CQ_BIG]), "the large ring never wrapped");

    // Phase 9: rings of 2 and 4 entries wrap inside what would be one burst
    for (int k = 0; k < 3; k++) begin
      logic [QP_W-1:0] qps [$];
      qps.delete();
      for (int i = 0; i < 6; i++) qps.push_back(QP_T);
      held_batch(qps, "wrap in a 2-entry ring");
      qps.delete();
      for (int i = 0; i < 6 + k; i++) qps.push_back(QP_A);
      held_batch(qps, "wrap in a 4-entry ring");
    end

    // Phase 10: CQEs of two CQs in turn never share a burst
    begin
      logic [QP_W-1:0] qps [$];
      for (int i = 0; i < 12; i++) qps.push_back((i % 2) ? QP_T : QP_E);
      held_batch(qps, "alternating CQs");
    end

    // Phase 11: an error response to a burst of 9 entries. It is reported
    // once for the burst, counted, and the next bursts go on as usual.
    begin
      logic [QP_W-1:0] qps [$];
      int errors_before;
      errors_before = done_errors;
      slverr_burst = bursts + 2;
      // The first burst is the blocker of another CQ, the second holds all 9
      for (int i = 0; i < 9; i++) qps.push_back(QP_E);
      held_batch(qps, "error response on a burst");
      check(done_errors == errors_before + 1, $sformatf("%0d error reports for one failed burst",
                                                        done_errors - errors_before));
      check(last_error_count == 9, $sformatf("the failed burst was reported with %0d entries", last_error_count));
      held_batch(qps, "bursts after the error");
    end

    // Phase 12: throughput at 1.5 us of write latency. Every packet of a 1 KB
    // write-with-immediate stream brings a receive CQE and a progress event, and
    // every 8 packets one ACK brings 8 send completions of one QP, each stream
    // offered at 25.3 million a second.
    begin
      int start;
      int window_recv;
      int window_send;
      int window_start;
      int window_end;
      int bursts_before;
      int writes_before;
      real recv_rate;
      real send_rate;
      for (int q = 0; q < RATE_QPS; q++) begin
        set_qp(QP_RATE + QP_W'(q), QPS_RTS, CQ_RATE_RECV, CQ_RATE_SEND);
      end
      mem_fast = 1'b1;
      b_latency = WRITE_LATENCY;
      u_ctx.fixed_timing = 1'b1;
      peak_outstanding = 0;
      bursts_before = bursts;
      writes_before = cqe_writes;
      start = cycle;
      fork
        for (int p = 0; p < RATE_PACKETS; p++) begin
          logic [QP_W-1:0] qp;
          qp = QP_RATE + QP_W'(p % RATE_QPS);
          while (cycle < start + p * RATE_INTERVAL) @(posedge clk);
          expect_cqe(CQ_RATE_RECV, 32'(p), 32'd1024, 16'd0, qp, CQE_WRITE_IMM_RECV, ST_OK, 24'(1000 + p));
          expect_progress(qp, 24'(1001 + p), 16'(b_sent));
          push_event(EV_RECV_CQE, qp, 24'(1000 + p), 32'(p), 32'd1024, ST_OK, 16'(b_sent));
          push_event(EV_PROGRESS, qp, 24'(1001 + p), 32'd0, 32'd0, ST_OK, 16'(b_sent));
        end
        for (int a = 0; a < RATE_PACKETS / 8; a++) begin
          logic [QP_W-1:0] qp;
          qp = QP_RATE + QP_W'((5 * a) % RATE_QPS);
          while (cycle < start + 8 * a * RATE_INTERVAL) @(posedge clk);
          // The in-flight tracker pops one WR per lock, about 7 cycles apart
          for (int i = 0; i < 8; i++) begin
            expect_cqe(CQ_RATE_SEND, 32'd0, 32'd0, 16'(8 * a + i), qp, CQE_WRITE_IMM_SENT, ST_OK, 24'd0);
            push_send(qp, 16'(8 * a + i), 1'b1, ST_OK);
            repeat (5) @(posedge clk);
          end
        end
        begin
          while (cycle < start + RATE_WARMUP) @(posedge clk);
          window_start = cycle;
          window_recv = cqes_on[CQ_RATE_RECV];
          window_send = cqes_on[CQ_RATE_SEND];
          while (cycle < start + RATE_PACKETS * RATE_INTERVAL) @(posedge clk);
          window_end = cycle;
          window_recv = cqes_on[CQ_RATE_RECV] - window_recv;
          window_send = cqes_on[CQ_RATE_SEND] - window_send;
        end
      join
      wait_quiet();
      check_drained("throughput");
      recv_rate = CLOCK_MHZ * real'(window_recv) / real'(window_end - window_start);
      send_rate = CLOCK_MHZ * real'(window_send) / real'(window_end - window_start);
      $display("CQE rate at %0d cycles of write latency: receive %0.1f M/s, send %0.1f M/s, offered %0.1f M/s each",
               WRITE_LATENCY, recv_rate, send_rate, CLOCK_MHZ / real'(RATE_INTERVAL));
      $display("CQE bursts: %0d for %0d CQEs, peak %0d outstanding", bursts - bursts_before,
               cqe_writes - writes_before, peak_outstanding);
      check(recv_rate >= TARGET_MPS, $sformatf("receive CQEs at %0.1f M/s, below %0.1f", recv_rate, TARGET_MPS));
      check(send_rate >= TARGET_MPS, $sformatf("send CQEs at %0.1f M/s, below %0.1f", send_rate, TARGET_MPS));
      mem_fast = 1'b0;
      b_latency = 0;
      u_ctx.fixed_timing = 1'b0;
    end

    // Totals
    check(done_errors == 3, $sformatf("%0d CQE error reports, 3 injected", done_errors));
    check(done_checked >= MANY_FLUSHED + 5, $sformatf("only %0d flush-done write-backs checked", done_checked));
    check(done_seen == bursts && done_cqes == cqe_writes && cnt_seen == cqe_writes,
          $sformatf("%0d CQEs in %0d bursts, %0d reports of %0d CQEs, %0d counter pulses", cqe_writes, bursts,
                    done_seen, done_cqes, cnt_seen));
    errors += ctx_errors;
    if (errors == 0 && checks > 100) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
