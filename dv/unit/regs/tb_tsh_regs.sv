// Register and doorbell port test: AXI4-Lite tasks against a behavioral
// context store, CQ producer, MSI target and MR lookup stream.
module tb_tsh_regs;
  import tsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int CTX_LATENCY_MIN = 3;
  localparam int CTX_LATENCY_MAX = 8;
  localparam int LOCK_LIMIT = 8;
  localparam int POLL_LIMIT = 200;

  // Register map, as the firmware sees it
  localparam logic [19:0] A_ID = 20'h00000;
  localparam logic [19:0] A_VERSION = 20'h00004;
  localparam logic [19:0] A_CTRL = 20'h00008;
  localparam logic [19:0] A_STATUS = 20'h0000C;
  localparam logic [19:0] A_SRC_MAC_LO = 20'h00010;
  localparam logic [19:0] A_SRC_MAC_HI = 20'h00014;
  localparam logic [19:0] A_SRC_IPV4 = 20'h00018;
  localparam logic [19:0] A_SRC_IPV6 = 20'h00020;
  localparam logic [19:0] A_UDP_DPORT = 20'h00030;
  localparam logic [19:0] A_ERR_STICKY = 20'h00080;
  localparam logic [19:0] A_COUNTER = 20'h00100;
  localparam logic [19:0] A_QP_CFG = 20'h01000;
  localparam logic [19:0] A_QP_SQ_PSN = 20'h01020;
  localparam logic [19:0] A_QP_RQ_PSN = 20'h01024;
  localparam logic [19:0] A_QP_RATE = 20'h01028;
  localparam logic [19:0] A_QP_CMD = 20'h01040;
  localparam logic [19:0] A_QP_CMD_STATUS = 20'h01044;
  localparam logic [19:0] A_CTX_READ = 20'h01080;
  localparam logic [19:0] A_ROUTE = 20'h02000;
  localparam logic [19:0] A_CQ = 20'h04000;
  localparam logic [19:0] A_MR = 20'h08000;
  localparam logic [19:0] A_SEND_DB = 20'h40000;
  localparam logic [19:0] A_RECV_DB = 20'h41000;

  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // Port registers: address, writable bits, reset value
  typedef struct {
    logic [19:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } port_reg_t;

  localparam int NUM_PORT_REGS = 23;
  port_reg_t port_regs [NUM_PORT_REGS] = '{
    '{20'h008, 32'h0000_0007, 32'h0000_0004},
    '{20'h010, 32'hFFFF_FFFF, 32'h0},
    '{20'h014, 32'h0000_FFFF, 32'h0},
    '{20'h018, 32'hFFFF_FFFF, 32'h0},
    '{20'h020, 32'hFFFF_FFFF, 32'h0},
    '{20'h024, 32'hFFFF_FFFF, 32'h0},
    '{20'h028, 32'hFFFF_FFFF, 32'h0},
    '{20'h02C, 32'hFFFF_FFFF, 32'h0},
    '{20'h030, 32'h0000_FFFF, 32'h0000_4C54},
    '{20'h034, 32'h0000_0FFF, 32'h0},
    '{20'h038, 32'h0000_003F, 32'h0},
    '{20'h040, 32'h0001_FFFF, 32'h0001_0000},
    '{20'h044, 32'h0000_FFFF, 32'd24},
    '{20'h048, 32'h0000_FFFF, 32'd80},
    '{20'h04C, 32'h0000_000F, 32'd8},
    '{20'h050, 32'h0000_FFFF, 32'd16},
    '{20'h054, 32'h0000_000F, 32'd1},
    '{20'h058, 32'h0000_FFFF, 32'h0000_0400},
    '{20'h05C, 32'h0000_0FFF, 32'd80},
    '{20'h060, 32'h0000_0FFF, 32'd80},
    '{20'h064, 32'h0000_FFFF, 32'h0000_0400},
    '{20'h080, 32'h0000_0000, 32'h0},
    '{20'h00C, 32'h0000_0000, 32'h4}
  };

  // Clock, reset, verdict
  logic i_clk;
  logic i_rst_n;
  int cycle;
  int errors;
  int checks;

  initial begin
    i_clk = 1'b0;
    forever #5 i_clk = !i_clk;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("check failed at cycle %0d: %s", cycle, what);
    end
  endtask

  // DUT signals
  logic axil_awvalid;
  logic axil_awready;
  logic [19:0] axil_awaddr;
  logic axil_wvalid;
  logic axil_wready;
  logic [31:0] axil_wdata;
  logic [3:0] axil_wstrb;
  logic axil_bvalid;
  logic axil_bready;
  logic [1:0] axil_bresp;
  logic axil_arvalid;
  logic axil_arready;
  logic [19:0] axil_araddr;
  logic axil_rvalid;
  logic axil_rready;
  logic [31:0] axil_rdata;
  logic [1:0] axil_rresp;
  port_cfg_t cfg;
  route_t [NUM_ROUTE-1:0] routes;
  cq_cfg_t [NUM_CQ-1:0] cq_cfg;
  logic [NUM_CQ-1:0][15:0] cq_pi;
  logic mr_rd_valid;
  logic [MR_W-1:0] mr_rd_idx;
  mr_t mr_rd_data;
  logic ctx_req_valid;
  logic ctx_req_ready;
  ctx_req_t ctx_req;
  logic ctx_rsp_valid;
  ctx_t ctx_rsp_data;
  logic ctx_wr_valid;
  logic ctx_wr_ready;
  ctx_wr_t ctx_wr;
  logic wake_valid;
  logic wake_ready;
  logic [QP_W-1:0] wake_qp;
  logic credit_valid;
  logic credit_ready;
  logic [QP_W-1:0] credit_qp;
  logic err_valid;
  logic err_ready;
  err_req_t err;
  logic err_done;
  logic cqe_done_valid;
  cqe_done_t cqe_done;
  logic msi_aw_valid;
  logic msi_aw_ready;
  mem_a_t msi_aw;
  logic msi_w_valid;
  logic msi_w_ready;
  mem_w_t msi_w;
  logic msi_b_valid;
  logic [1:0] msi_b_resp;
  cnt_vec_t tb_cnt;
  cnt_vec_t dut_cnt;
  logic idle;
  logic dut_idle;

  tsh_regs dut (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_axil_awvalid(axil_awvalid),
    .o_axil_awready(axil_awready),
    .i_axil_awaddr(axil_awaddr),
    .i_axil_wvalid(axil_wvalid),
    .o_axil_wready(axil_wready),
    .i_axil_wdata(axil_wdata),
    .i_axil_wstrb(axil_wstrb),
    .o_axil_bvalid(axil_bvalid),
    .i_axil_bready(axil_bready),
    .o_axil_bresp(axil_bresp),
    .i_axil_arvalid(axil_arvalid),
    .o_axil_arready(axil_arready),
    .i_axil_araddr(axil_araddr),
    .o_axil_rvalid(axil_rvalid),
    .i_axil_rready(axil_rready),
    .o_axil_rdata(axil_rdata),
    .o_axil_rresp(axil_rresp),
    .o_cfg(cfg),
    .o_routes(routes),
    .o_cq_cfg(cq_cfg),
    .i_cq_pi(cq_pi),
    .i_mr_rd_valid(mr_rd_valid),
    .i_mr_rd_idx(mr_rd_idx),
    .o_mr_rd_data(mr_rd_data),
    .o_ctx_req_valid(ctx_req_valid),
    .i_ctx_req_ready(ctx_req_ready),
    .o_ctx_req(ctx_req),
    .i_ctx_rsp_valid(ctx_rsp_valid),
    .i_ctx_rsp_data(ctx_rsp_data),
    .o_ctx_wr_valid(ctx_wr_valid),
    .i_ctx_wr_ready(ctx_wr_ready),
    .o_ctx_wr(ctx_wr),
    .o_wake_valid(wake_valid),
    .i_wake_ready(wake_ready),
    .o_wake_qp(wake_qp),
    .o_credit_valid(credit_valid),
    .i_credit_ready(credit_ready),
    .o_credit_qp(credit_qp),
    .o_err_valid(err_valid),
    .i_err_ready(err_ready),
    .o_err(err),
    .i_err_done(err_done),
    .i_cqe_done_valid(cqe_done_valid),
    .i_cqe_done(cqe_done),
    .o_msi_aw_valid(msi_aw_valid),
    .i_msi_aw_ready(msi_aw_ready),
    .o_msi_aw(msi_aw),
    .o_msi_w_valid(msi_w_valid),
    .i_msi_w_ready(msi_w_ready),
    .o_msi_w(msi_w),
    .i_msi_b_valid(msi_b_valid),
    .i_msi_b_resp(msi_b_resp),
    .i_cnt(tb_cnt | dut_cnt),
    .i_idle(idle && dut_idle),
    .i_ctx_init_done(1'b1),
    .o_cnt(dut_cnt),
    .o_idle(dut_idle)
  );

  // Every ready and valid output is low from the second cycle of a reset
  logic rst_seen_r;

  always @(posedge i_clk) begin
    rst_seen_r <= !i_rst_n;
    if (!i_rst_n && rst_seen_r) begin
      check(!(axil_awready || axil_wready || axil_arready || axil_bvalid || axil_rvalid
              || ctx_req_valid || ctx_wr_valid || wake_valid || credit_valid || err_valid
              || msi_aw_valid || msi_w_valid), "ready or valid output high in reset");
    end
  end

  // AXI4-Lite master
  task automatic axil_write(input logic [19:0] addr, input logic [31:0] data,
                            output logic [1:0] resp);
    int order;
    int gap;
    order = $urandom_range(0, 2);
    gap = $urandom_range(1, 4);
    fork
      begin
        if (order == 2) begin
          repeat (gap) @(posedge i_clk);
        end
        axil_awvalid <= 1'b1;
        axil_awaddr <= addr;
        do @(posedge i_clk); while (!axil_awready);
        axil_awvalid <= 1'b0;
        axil_awaddr <= 'x;
      end
      begin
        if (order == 1) begin
          repeat (gap) @(posedge i_clk);
        end
        axil_wvalid <= 1'b1;
        axil_wdata <= data;
        axil_wstrb <= 4'hF;
        do @(posedge i_clk); while (!axil_wready);
        axil_wvalid <= 1'b0;
        axil_wdata <= 'x;
      end
    join
    repeat ($urandom_range(0, 2)) @(posedge i_clk);
    axil_bready <= 1'b1;
    do @(posedge i_clk); while (!axil_bvalid);
    resp = axil_bresp;
    axil_bready <= 1'b0;
  endtask

  task automatic axil_read(input logic [19:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    axil_arvalid <= 1'b1;
    axil_araddr <= addr;
    do @(posedge i_clk); while (!axil_arready);
    axil_arvalid <= 1'b0;
    axil_araddr <= 'x;
    repeat ($urandom_range(0, 2)) @(posedge i_clk);
    axil_rready <= 1'b1;
    do @(posedge i_clk); while (!axil_rvalid);
    data = axil_rdata;
    resp = axil_rresp;
    axil_rready <= 1'b0;
  endtask

  task automatic write_ok(input logic [19:0] addr, input logic [31:0] data, input string what);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check(resp == OKAY, $sformatf("%s: write 0x%05h answered %0d", what, addr, resp));
  endtask

  task automatic write_expect(input logic [19:0] addr, input logic [31:0] data,
                              input logic [1:0] exp_resp, input string what);
    logic [1:0] resp;
    axil_write(addr, data, resp);
    check(resp == exp_resp, $sformatf("%s: write 0x%05h answered %0d, expected %0d",
                                      what, addr, resp, exp_resp));
  endtask

  task automatic read_expect(input logic [19:0] addr, input logic [31:0] exp_data,
                             input string what);
    logic [31:0] data;
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp == OKAY && data === exp_data,
          $sformatf("%s: read 0x%05h gave 0x%08h resp %0d, expected 0x%08h",
                    what, addr, data, resp, exp_data));
  endtask

  task automatic read_word(input logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    check(resp == OKAY, $sformatf("read 0x%05h answered %0d", addr, resp));
  endtask

  // Context store model: in-order answers after a few cycles, one lock at a time
  typedef struct {
    int qp;
    int due;
    bit lock;
  } ctx_pending_t;

  logic [CTX_W-1:0] ctx_mem [NUM_QP];
  ctx_t exp_ctx [NUM_QP];
  ctx_pending_t ctx_queue [$];
  bit lock_held;
  int lock_qp;
  int lock_start;
  bit lock_wr_seen;
  int ctx_writes;
  ctx_mask_t last_mask;
  int model_cycle;

  always @(posedge i_clk) begin
    model_cycle++;
    if (!i_rst_n) begin
      ctx_queue.delete();
      lock_held = 1'b0;
      lock_wr_seen = 1'b0;
      ctx_rsp_valid <= 1'b0;
      ctx_req_ready <= 1'b0;
      ctx_wr_ready <= 1'b0;
    end else begin
      ctx_rsp_valid <= 1'b0;
      if (lock_held && ctx_wr_valid) begin
        lock_wr_seen = 1'b1;
      end
      if (lock_held && !lock_wr_seen && (model_cycle - lock_start > LOCK_LIMIT)) begin
        check(1'b0, $sformatf("QP %0d locked without a write-back for %0d cycles",
                              lock_qp, LOCK_LIMIT));
        lock_wr_seen = 1'b1;
      end
      if (ctx_wr_valid && ctx_wr_ready) begin
        check(lock_held && (int'(ctx_wr.qp) == lock_qp),
              $sformatf("context write for QP %0d without its lock", ctx_wr.qp));
        for (int b = 0; b < CTX_BYTES; b++) begin
          if (ctx_wr.mask[b]) begin
            ctx_mem[ctx_wr.qp][8*b+:8] = ctx_wr.data[8*b+:8];
          end
        end
        last_mask = ctx_wr.mask;
        ctx_writes++;
        lock_held = 1'b0;
        lock_wr_seen = 1'b0;
      end
      if (ctx_req_valid && ctx_req_ready) begin
        check(!lock_held && ctx_queue.size() == 0, "second context request while one is open");
        ctx_queue.push_back('{qp: int'(ctx_req.qp),
                              due: model_cycle + $urandom_range(CTX_LATENCY_MIN, CTX_LATENCY_MAX),
                              lock: ctx_req.lock});
      end
      if (ctx_queue.size() > 0 && ctx_queue[0].due <= model_cycle) begin
        ctx_rsp_valid <= 1'b1;
        ctx_rsp_data <= ctx_t'(ctx_mem[ctx_queue[0].qp]);
        if (ctx_queue[0].lock) begin
          lock_held = 1'b1;
          lock_qp = ctx_queue[0].qp;
          lock_start = model_cycle + 1;
          lock_wr_seen = 1'b0;
        end
        void'(ctx_queue.pop_front());
      end
      ctx_req_ready <= ($urandom_range(0, 3) != 0);
      ctx_wr_ready <= ($urandom_range(0, 3) != 0);
    end
  end

  // Wake, credit and error consumers
  int wake_log [$];
  int credit_log [$];
  err_req_t err_log [$];
  bit err_hold;
  bit err_done_hold;
  int err_done_wait;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_ready <= 1'b0;
      credit_ready <= 1'b0;
      err_ready <= 1'b0;
      err_done <= 1'b0;
      err_done_wait = -1;
    end else begin
      // The path manager writes the state a few cycles after it takes a request
      err_done <= 1'b0;
      if (err_done_wait == 0 && !err_done_hold) begin
        err_done <= 1'b1;
        err_done_wait = -1;
      end else if (err_done_wait > 0) begin
        err_done_wait--;
      end
      if (wake_valid && wake_ready) begin
        wake_log.push_back(int'(wake_qp));
      end
      if (credit_valid && credit_ready) begin
        credit_log.push_back(int'(credit_qp));
      end
      if (err_valid && err_ready) begin
        err_log.push_back(err);
        err_done_wait = $urandom_range(2, 12);
      end
      wake_ready <= ($urandom_range(0, 2) != 0);
      credit_ready <= ($urandom_range(0, 2) != 0);
      err_ready <= !err_hold && ($urandom_range(0, 1) != 0);
    end
  end

  // MSI target: one B response per write once its AW and W are both in,
  // after a few cycles, unless the test holds them back
  mem_a_t msi_aw_log [$];
  mem_w_t msi_w_log [$];
  int msi_aw_count;
  int msi_w_count;
  int msi_b_count;
  int msi_out_max;
  bit msi_b_hold;
  bit msi_b_error_next;
  int msi_b_wait;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      msi_aw_ready <= 1'b0;
      msi_w_ready <= 1'b0;
      msi_b_valid <= 1'b0;
      msi_b_resp <= OKAY;
      msi_aw_count = 0;
      msi_w_count = 0;
      msi_b_count = 0;
      msi_b_wait = 0;
    end else begin
      if (msi_aw_valid && msi_aw_ready) begin
        msi_aw_log.push_back(msi_aw);
        msi_aw_count++;
      end
      if (msi_w_valid && msi_w_ready) begin
        msi_w_log.push_back(msi_w);
        msi_w_count++;
      end
      if (msi_aw_count - msi_b_count > msi_out_max) begin
        msi_out_max = msi_aw_count - msi_b_count;
      end
      msi_aw_ready <= ($urandom_range(0, 2) != 0);
      msi_w_ready <= ($urandom_range(0, 2) != 0);
      msi_b_valid <= 1'b0;
      msi_b_resp <= OKAY;
      if (msi_b_wait > 0) begin
        msi_b_wait--;
      end else if (!msi_b_hold && (msi_b_count < msi_aw_count) && (msi_b_count < msi_w_count)) begin
        msi_b_valid <= 1'b1;
        msi_b_resp <= msi_b_error_next ? SLVERR : OKAY;
        msi_b_error_next = 1'b0;
        msi_b_count++;
        msi_b_wait = $urandom_range(1, 6);
      end
    end
  end

  // MR lookups: the model keeps the entry before and after a firmware write
  // in flight, and a lookup may see either until the write's B arrives.
  mr_t mr_old [NUM_MR];
  mr_t mr_new [NUM_MR];
  bit mr_busy [NUM_MR];
  bit mr_new_seen [NUM_MR];
  bit [3:0] mr_written [NUM_MR];
  bit lookups_on;
  int lookup_checks;
  logic lookup_pending;
  logic [MR_W-1:0] lookup_idx;

  function automatic bit mr_match(input mr_t got, input mr_t want, input bit [3:0] written);
    if (got.valid !== want.valid) return 1'b0;
    if (written[0] && got.base[31:0] !== want.base[31:0]) return 1'b0;
    if (written[1] && got.base[47:32] !== want.base[47:32]) return 1'b0;
    if (written[2] && got.length !== want.length) return 1'b0;
    if (written[3] && (got.key_tag !== want.key_tag || got.write_enable !== want.write_enable)) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      mr_rd_valid <= 1'b0;
      lookup_pending <= 1'b0;
    end else begin
      if (lookup_pending) begin
        lookup_checks++;
        if (mr_busy[lookup_idx] && !mr_new_seen[lookup_idx]) begin
          if (mr_match(mr_rd_data, mr_new[lookup_idx], mr_written[lookup_idx] | 4'b1000)) begin
            mr_new_seen[lookup_idx] = 1'b1;
          end else begin
            check(mr_match(mr_rd_data, mr_old[lookup_idx], mr_written[lookup_idx]),
                  $sformatf("MR %0d lookup during a write matches neither entry", lookup_idx));
          end
        end else if (mr_busy[lookup_idx]) begin
          check(mr_match(mr_rd_data, mr_new[lookup_idx], mr_written[lookup_idx]),
                $sformatf("MR %0d lookup went back to the old entry", lookup_idx));
        end else begin
          check(mr_match(mr_rd_data, mr_old[lookup_idx], mr_written[lookup_idx]),
                $sformatf("MR %0d lookup mismatch", lookup_idx));
        end
      end
      lookup_pending <= mr_rd_valid;
      lookup_idx <= mr_rd_idx;
      mr_rd_valid <= lookups_on && ($urandom_range(0, 1) != 0);
      mr_rd_idx <= MR_W'($urandom_range(0, 7));
    end
  end

  // Expected counter values
  longint exp_count [NUM_CNT];

  task automatic pulse_counters(input int rounds);
    for (int r = 0; r < rounds; r++) begin
      cnt_vec_t pulse;
      pulse = cnt_vec_t'({$urandom, $urandom});
      pulse[CNT_DB_IGNORED] = 1'b0;
      pulse[CNT_DB_REFUSED] = 1'b0;
      pulse[CNT_MSI_SENT] = 1'b0;
      tb_cnt <= pulse;
      for (int n = 0; n < NUM_CNT; n++) begin
        exp_count[n] += pulse[n];
      end
      @(posedge i_clk);
    end
    tb_cnt <= '0;
    @(posedge i_clk);
  endtask

  task automatic check_counter(input int n, input string what);
    read_expect(A_COUNTER + 20'(4 * n), 32'(exp_count[n]), what);
  endtask

  // Staging values of one qp_modify
  typedef struct {
    logic [1:0] mtu;
    logic gbn;
    logic ipv6;
    logic [2:0] prio;
    logic [2:0] retry_limit;
    logic [1:0] path_count_m1;
    logic [3:0] sq_log_size;
    logic [3:0] send_cq;
    logic [3:0] recv_cq;
    logic [15:0] dest_qp;
    logic [11:0] rto_us;
    logic [47:0] sq_addr;
    logic [15:0] sport [NUM_PATH];
    logic [3:0] route [NUM_PATH];
    logic [23:0] sq_psn;
    logic [23:0] rq_psn;
    logic [15:0] rate;
  } stage_t;

  function automatic stage_t random_stage(input int send_cq, input int recv_cq, input int sq_log);
    stage_t s;
    s.mtu = 2'($urandom_range(0, 2));
    s.gbn = 1'($urandom);
    s.ipv6 = 1'($urandom);
    s.prio = 3'($urandom);
    s.retry_limit = 3'($urandom);
    s.path_count_m1 = 2'($urandom);
    s.sq_log_size = 4'(sq_log);
    s.send_cq = 4'(send_cq);
    s.recv_cq = 4'(recv_cq);
    s.dest_qp = 16'($urandom);
    s.rto_us = 12'($urandom_range(1, 4095));
    s.sq_addr = {36'({$urandom, $urandom}), 12'h000};
    for (int p = 0; p < NUM_PATH; p++) begin
      s.sport[p] = 16'($urandom);
      s.route[p] = 4'($urandom);
    end
    s.sq_psn = 24'($urandom);
    s.rq_psn = 24'($urandom);
    s.rate = 16'($urandom);
    return s;
  endfunction

  task automatic write_stage(input stage_t s);
    logic [31:0] words [10];
    words[0] = {8'h00, s.recv_cq, s.send_cq, s.sq_log_size, s.path_count_m1, s.retry_limit,
                s.prio, s.ipv6, s.gbn, s.mtu};
    words[1] = {4'h0, s.rto_us, s.dest_qp};
    words[2] = s.sq_addr[43:12];
    words[3] = {28'h0, s.sq_addr[47:44]};
    for (int p = 0; p < NUM_PATH; p++) begin
      words[4+p] = {12'h0, s.route[p], s.sport[p]};
    end
    for (int w = 0; w < 8; w++) begin
      write_ok(A_QP_CFG + 20'(4 * w), words[w], "staging");
    end
    write_ok(A_QP_SQ_PSN, {8'h00, s.sq_psn}, "staging");
    write_ok(A_QP_RQ_PSN, {8'h00, s.rq_psn}, "staging");
    write_ok(A_QP_RATE, {16'h0, s.rate}, "staging");
    for (int w = 0; w < 8; w++) begin
      read_expect(A_QP_CFG + 20'(4 * w), words[w], "staging read-back");
    end
    read_expect(A_QP_SQ_PSN, {8'h00, s.sq_psn}, "staging read-back");
    read_expect(A_QP_RQ_PSN, {8'h00, s.rq_psn}, "staging read-back");
    read_expect(A_QP_RATE, {16'h0, s.rate}, "staging read-back");
  endtask

  // The context a QP gets when it leaves RESET
  function automatic ctx_t opened_ctx(input stage_t s, input qp_state_e state);
    ctx_t c;
    c = '0;
    c.cfg.mtu = mtu_e'(s.mtu);
    c.cfg.gbn = s.gbn;
    c.cfg.ipv6 = s.ipv6;
    c.cfg.prio = s.prio;
    c.cfg.retry_limit = s.retry_limit;
    c.cfg.path_count_m1 = s.path_count_m1;
    c.cfg.sq_log_size = s.sq_log_size;
    c.cfg.send_cq = s.send_cq;
    c.cfg.recv_cq = s.recv_cq;
    c.cfg.dest_qp = s.dest_qp;
    c.cfg.rto_us = s.rto_us;
    c.cfg.sq_base = s.sq_addr[47:12];
    for (int p = 0; p < NUM_PATH; p++) begin
      c.cfg.paths[p].sport = s.sport[p];
      c.cfg.paths[p].route = s.route[p];
    end
    c.db.state = state;
    c.db.err_cqe_reserved = 1'b1;
    c.sched.next_psn = s.sq_psn;
    c.retx.acked_psn = s.sq_psn;
    c.resp.epsn = s.rq_psn;
    c.cmpl.ack_psn = s.rq_psn;
    c.ack.ack_psn_sent = s.rq_psn;
    c.path.rate = s.rate;
    return c;
  endfunction

  task automatic check_ctx(input int qp, input string what);
    ctx_t got;
    ctx_t want;
    got = ctx_t'(ctx_mem[qp]);
    want = exp_ctx[qp];
    check(got.cfg === want.cfg, $sformatf("%s: QP %0d cfg group", what, qp));
    check(got.db === want.db, $sformatf("%s: QP %0d db group (state %0d sq_pi %0d rq_posted %0d, expected %0d %0d %0d)",
                                        what, qp, got.db.state, got.db.sq_pi, got.db.rq_posted,
                                        want.db.state, want.db.sq_pi, want.db.rq_posted));
    check(got.sched === want.sched, $sformatf("%s: QP %0d sched group", what, qp));
    check(got.inflight === want.inflight, $sformatf("%s: QP %0d inflight group", what, qp));
    check(got.retx === want.retx, $sformatf("%s: QP %0d retx group", what, qp));
    check(got.path === want.path, $sformatf("%s: QP %0d path group", what, qp));
    check(got.resp === want.resp, $sformatf("%s: QP %0d resp group", what, qp));
    check(got.cmpl === want.cmpl, $sformatf("%s: QP %0d cmpl group", what, qp));
    check(got.ack === want.ack, $sformatf("%s: QP %0d ack group", what, qp));
    check(got.sched_ext === want.sched_ext, $sformatf("%s: QP %0d scheduler byte", what, qp));
  endtask

  // Fill every group with noise, as other units would have left it
  task automatic scramble_ctx(input int qp, input qp_state_e state);
    ctx_t c;
    for (int w = 0; w < CTX_W / 32; w++) begin
      c[32*w+:32] = $urandom;
    end
    c.db.state = state;
    ctx_mem[qp] = c;
    exp_ctx[qp] = c;
  endtask

  // CQ model
  int cq_log [NUM_CQ];
  bit cq_valid [NUM_CQ];
  int cq_reserved [NUM_CQ];
  int cq_ci [NUM_CQ];
  logic [47:0] cq_msi [NUM_CQ];

  task automatic check_reserved(input string what);
    for (int c = 0; c < NUM_CQ; c++) begin
      check(int'(dut.u_cq.reserved_r[c]) == cq_reserved[c],
            $sformatf("%s: CQ %0d holds %0d reservations, expected %0d",
                      what, c, dut.u_cq.reserved_r[c], cq_reserved[c]));
    end
  endtask

  // qp_modify
  task automatic qp_command(input int qp, input int state, input bit modify);
    write_ok(A_QP_CMD, {modify, 12'h000, 3'(state), 6'h00, 10'(qp)}, "QP_CMD");
  endtask

  task automatic wait_command(output logic [3:0] status);
    logic [31:0] data;
    int polls;
    polls = 0;
    do begin
      read_word(A_QP_CMD_STATUS, data);
      polls++;
    end while (data[0] && polls < POLL_LIMIT);
    check(!data[0], "qp_modify still busy after polling");
    status = data[7:4];
  endtask

  task automatic modify_expect(input int qp, input int state, input modify_status_e exp_status,
                               input string what);
    logic [3:0] status;
    int writes_before;
    writes_before = ctx_writes;
    qp_command(qp, state, 1'b1);
    wait_command(status);
    check(status == exp_status, $sformatf("%s: QP %0d to state %0d gave status %0d, expected %0d",
                                          what, qp, state, status, exp_status));
    check(ctx_writes == writes_before + 1, $sformatf("%s: one context write-back", what));
    check_ctx(qp, what);
  endtask

  // Doorbells
  task automatic send_doorbell(input int qp, input int pi, input logic [1:0] exp_resp,
                               input bit exp_wake, input string what);
    int wakes_before;
    int writes_before;
    wakes_before = wake_log.size();
    writes_before = ctx_writes;
    write_expect(A_SEND_DB + 20'(4 * qp), 32'(pi), exp_resp, what);
    repeat (12) @(posedge i_clk);
    check(ctx_writes == writes_before + 1, $sformatf("%s: one context write-back", what));
    if (exp_wake) begin
      check(wake_log.size() == wakes_before + 1 && wake_log[$] == qp,
            $sformatf("%s: wake-up for QP %0d", what, qp));
    end else begin
      check(wake_log.size() == wakes_before, $sformatf("%s: no wake-up", what));
    end
    check_ctx(qp, what);
  endtask

  task automatic recv_post(input int qp, input int count, input logic [1:0] exp_resp,
                           input bit exp_credit, input string what);
    int credits_before;
    credits_before = credit_log.size();
    write_expect(A_RECV_DB + 20'(4 * qp), 32'(count), exp_resp, what);
    repeat (12) @(posedge i_clk);
    if (exp_credit) begin
      check(credit_log.size() == credits_before + 1 && credit_log[$] == qp,
            $sformatf("%s: credit ACK for QP %0d", what, qp));
    end else begin
      check(credit_log.size() == credits_before, $sformatf("%s: no credit ACK", what));
    end
    check_ctx(qp, what);
  endtask

  // CQ configuration
  task automatic setup_cq(input int c, input int log_size, input bit valid, input logic [47:0] base,
                          input logic [47:0] msi);
    write_ok(A_CQ + 20'(32 * c), {base[31:6], 6'h00}, "CQ base");
    write_ok(A_CQ + 20'(32 * c + 4), {16'h0, base[47:32]}, "CQ base");
    write_ok(A_CQ + 20'(32 * c + 8), {valid, 27'h0, 4'(log_size)}, "CQ size");
    write_ok(A_CQ + 20'(32 * c + 24), {msi[31:2], 2'b00}, "CQ MSI");
    write_ok(A_CQ + 20'(32 * c + 28), {16'h0, msi[47:32]}, "CQ MSI");
    cq_log[c] = log_size;
    cq_valid[c] = valid;
    cq_msi[c] = {msi[47:2], 2'b00};
    read_expect(A_CQ + 20'(32 * c), {base[31:6], 6'h00}, "CQ base read-back");
    read_expect(A_CQ + 20'(32 * c + 4), {16'h0, base[47:32]}, "CQ base read-back");
    read_expect(A_CQ + 20'(32 * c + 8), {valid, 27'h0, 4'(log_size)}, "CQ size read-back");
    read_expect(A_CQ + 20'(32 * c + 24), {msi[31:2], 2'b00}, "CQ MSI read-back");
    read_expect(A_CQ + 20'(32 * c + 28), {16'h0, msi[47:32]}, "CQ MSI read-back");
    check(cq_cfg[c].base == base[47:6] && cq_cfg[c].log_size == 4'(log_size)
          && cq_cfg[c].valid == valid, $sformatf("CQ %0d configuration output", c));
  endtask

  // A firmware CI write, with the rule applied by the model
  task automatic write_ci(input int c, input int ci, input string what, input bit check_now = 1'b1);
    int advance;
    int room;
    advance = (ci - cq_ci[c]) & 16'hFFFF;
    room = (int'(cq_pi[c]) - cq_ci[c]) & 16'hFFFF;
    write_ok(A_CQ + 20'(32 * c + 12), 32'(ci), what);
    if (advance <= room) begin
      cq_ci[c] = ci;
      cq_reserved[c] = (cq_reserved[c] >= advance) ? cq_reserved[c] - advance : 0;
    end
    read_expect(A_CQ + 20'(32 * c + 12), 32'(cq_ci[c]), what);
    if (check_now) begin
      check_reserved(what);
    end
  endtask

  // MR writes, tracked by the lookup model
  task automatic mr_write(input int m, input int word, input logic [31:0] data);
    mr_t e;
    e = mr_old[m];
    case (word)
      0: e.base[31:0] = data;
      1: e.base[47:32] = data[15:0];
      2: e.length = data;
      default: begin
        e.key_tag = data[23:0];
        e.write_enable = data[30];
        e.valid = data[31];
      end
    endcase
    e.rsvd = '0;
    mr_new[m] = e;
    mr_new_seen[m] = 1'b0;
    mr_busy[m] = 1'b1;
    write_ok(A_MR + 20'(16 * m + 4 * word), data, "MR write");
    mr_old[m] = e;
    mr_written[m][word] = 1'b1;
    mr_busy[m] = 1'b0;
  endtask

  // MSI expectations
  task automatic expect_msi(input int c, input string what);
    int lane;
    mem_w_t w;
    repeat (40) @(posedge i_clk);
    check(msi_aw_log.size() == 1 && msi_w_log.size() == 1,
          $sformatf("%s: one MSI write (AW %0d, W %0d)", what, msi_aw_log.size(), msi_w_log.size()));
    if (msi_aw_log.size() > 0 && msi_w_log.size() > 0) begin
      lane = int'(cq_msi[c][5:2]);
      w = '0;
      w.data[32*lane+:32] = 32'(c);
      w.strb[4*lane+:4] = 4'hF;
      w.last = 1'b1;
      check(msi_aw_log[0].addr == {cq_msi[c][ADDR_W-1:6], 6'd0} && msi_aw_log[0].len == 8'd0,
            $sformatf("%s: MSI address 0x%012h, expected 0x%012h", what, msi_aw_log[0].addr, cq_msi[c]));
      check(msi_w_log[0] === w, $sformatf("%s: MSI data and strobes", what));
    end
    msi_aw_log.delete();
    msi_w_log.delete();
  endtask

  // Completed CQEs: the tests queue them, and one driver presents one a cycle
  // from the falling edge, so each cycle's valid and data come from a single
  // assignment and completions back to back stay one a cycle
  cqe_done_t cqe_done_q [$];

  always @(negedge i_clk) begin
    if (cqe_done_q.size() > 0) begin
      cqe_done_valid <= 1'b1;
      cqe_done <= cqe_done_q.pop_front();
    end else begin
      cqe_done_valid <= 1'b0;
    end
  end

  // One completion, presented at the next rising edge
  task automatic cqe_completed(input int c, input bit error);
    cqe_done_t d;
    d = '0;
    d.cq = CQ_W'(c);
    d.error = error;
    cqe_done_q.push_back(d);
    @(posedge i_clk);
  endtask

  // Reset, with an access in the first cycle after it
  task automatic reset_and_first_access(input int cycles);
    logic [31:0] addr_data;
    logic [1:0] bresp;
    logic [31:0] rdata;
    logic [1:0] rresp;
    i_rst_n <= 1'b0;
    axil_awvalid <= 1'b0;
    axil_wvalid <= 1'b0;
    axil_arvalid <= 1'b0;
    axil_bready <= 1'b0;
    axil_rready <= 1'b0;
    repeat (cycles) @(posedge i_clk);
    for (int q = 0; q < NUM_QP; q++) begin
      ctx_mem[q] = '0;
      exp_ctx[q] = '0;
    end
    for (int c = 0; c < NUM_CQ; c++) begin
      cq_log[c] = 0;
      cq_valid[c] = 1'b0;
      cq_reserved[c] = 0;
      cq_ci[c] = 0;
      cq_msi[c] = '0;
    end
    for (int m = 0; m < NUM_MR; m++) begin
      mr_old[m] = '0;
      mr_new[m] = '0;
      mr_busy[m] = 1'b0;
      mr_written[m] = '0;
    end
    for (int n = 0; n < NUM_CNT; n++) begin
      exp_count[n] = 0;
    end
    wake_log.delete();
    credit_log.delete();
    err_log.delete();
    msi_aw_log.delete();
    msi_w_log.delete();

    // Reset ends here; AW, W and AR are all offered in the same cycle
    addr_data = $urandom;
    i_rst_n <= 1'b1;
    axil_awvalid <= 1'b1;
    axil_awaddr <= A_SRC_IPV4;
    axil_wvalid <= 1'b1;
    axil_wdata <= addr_data;
    axil_wstrb <= 4'hF;
    axil_arvalid <= 1'b1;
    axil_araddr <= A_ID;
    fork
      begin
        do @(posedge i_clk); while (!axil_awready);
        axil_awvalid <= 1'b0;
      end
      begin
        do @(posedge i_clk); while (!axil_wready);
        axil_wvalid <= 1'b0;
      end
      begin
        do @(posedge i_clk); while (!axil_arready);
        axil_arvalid <= 1'b0;
      end
    join
    axil_bready <= 1'b1;
    axil_rready <= 1'b1;
    fork
      begin
        do @(posedge i_clk); while (!axil_bvalid);
        bresp = axil_bresp;
        axil_bready <= 1'b0;
      end
      begin
        do @(posedge i_clk); while (!axil_rvalid);
        rdata = axil_rdata;
        rresp = axil_rresp;
        axil_rready <= 1'b0;
      end
    join
    check(bresp == OKAY, "first write after reset answered OKAY");
    check(rresp == OKAY && rdata == 32'h5453_4831, "first read after reset returns ID");
    read_expect(A_SRC_IPV4, addr_data, "first write after reset took effect");
    check(cfg.src_ipv4 == addr_data, "first write after reset reaches the configuration");
  endtask

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    read_expect(A_ID, 32'h5453_4831, "ID");
    read_expect(A_VERSION, 32'h0001_0000, "VERSION");
    for (int r = 0; r < NUM_PORT_REGS; r++) begin
      if (port_regs[r].addr != A_SRC_IPV4) begin
        read_expect(port_regs[r].addr, port_regs[r].reset, "reset value");
      end
    end
    for (int n = 0; n < NUM_CNT; n++) begin
      read_expect(A_COUNTER + 20'(4 * n), 32'h0, "counter after reset");
    end
    check(cfg.enable == 1'b0 && cfg.quiesce == 1'b0 && cfg.pace_200g == 1'b1, "CTRL outputs after reset");
    check(cfg.udp_dport == 16'h4C54 && cfg.drr_quantum == 17'h10000 && cfg.rto_lead_ticks == 16'd24
          && cfg.rnr_delay_ticks == 16'd80 && cfg.ack_count == 4'd8 && cfg.ack_timer_ticks == 16'd16
          && cfg.aimd_dec_shift == 4'd1 && cfg.aimd_inc_step == 16'h0400
          && cfg.aimd_dec_interval == 12'd80 && cfg.aimd_inc_interval == 12'd80
          && cfg.rate_min == 16'h0400 && cfg.vlan_id == '0 && cfg.dscp == '0 && cfg.src_mac == '0
          && cfg.src_ipv6 == '0, "configuration outputs after reset");
    check(routes == '0, "route table after reset");
    for (int c = 0; c < NUM_CQ; c++) begin
      read_expect(A_CQ + 20'(32 * c + 8), 32'h0, "CQ size after reset");
      read_expect(A_CQ + 20'(32 * c + 20), 32'h0, "CQ arm after reset");
    end
    read_word(A_QP_CMD_STATUS, data);
    check(data == 32'h0, "QP_CMD_STATUS after reset");
  endtask

  // DRR_QUANTUM keeps 17 bits and stores a value below 4,096 as 4,096
  function automatic logic [31:0] quantum_stored(input logic [31:0] value);
    return (value[16:0] < 17'd4096) ? 32'd4096 : {15'd0, value[16:0]};
  endfunction

  task automatic test_port_registers();
    logic [31:0] value [NUM_PORT_REGS];
    logic [19:0] unmapped [] = '{20'h0001C, 20'h0003C, 20'h00068, 20'h0007C, 20'h00084,
                                 20'h0016C, 20'h00FFC, 20'h02018, 20'h0201C, 20'h02200,
                                 20'h03000, 20'h04200, 20'h09000, 20'h10000, 20'h42000,
                                 20'h80000, 20'hFFFFC, 20'h01030, 20'h010D0, 20'h0104C};

    for (int r = 0; r < NUM_PORT_REGS; r++) begin
      value[r] = $urandom;
      write_ok(port_regs[r].addr, value[r], "port register write");
    end
    for (int r = 0; r < NUM_PORT_REGS; r++) begin
      if (port_regs[r].addr == 20'h040) begin
        read_expect(port_regs[r].addr, quantum_stored(value[r]), "DRR_QUANTUM read-back");
      end else if (port_regs[r].addr != A_ERR_STICKY && port_regs[r].addr != A_STATUS) begin
        read_expect(port_regs[r].addr, value[r] & port_regs[r].mask, "port register read-back");
      end
    end
    check(cfg.src_mac == {value[2][15:0], value[1]}, "src_mac output");
    check(cfg.src_ipv6 == {value[4], value[5], value[6], value[7]}, "src_ipv6 output, word 0 first on the wire");
    check(cfg.udp_dport == value[8][15:0] && cfg.vlan_id == value[9][11:0] && cfg.dscp == value[10][5:0],
          "UDP, VLAN and DSCP outputs");
    check(cfg.drr_quantum == 17'(quantum_stored(value[11])) && cfg.rto_lead_ticks == value[12][15:0]
          && cfg.rnr_delay_ticks == value[13][15:0] && cfg.ack_count == value[14][3:0]
          && cfg.ack_timer_ticks == value[15][15:0], "scheduler and ACK outputs");
    check(cfg.aimd_dec_shift == value[16][3:0] && cfg.aimd_inc_step == value[17][15:0]
          && cfg.aimd_dec_interval == value[18][11:0] && cfg.aimd_inc_interval == value[19][11:0]
          && cfg.rate_min == value[20][15:0], "rate control outputs");
    check({cfg.pace_200g, cfg.quiesce, cfg.enable} == value[0][2:0], "CTRL outputs");

    // The quantum clamp at one 4,096-byte packet, and the value just above it
    write_ok(20'h040, 32'd4095, "small quantum");
    read_expect(20'h040, 32'd4096, "quantum below 4,096 stored as 4,096");
    write_ok(20'h040, 32'hFFFF_1001, "quantum with high bits");
    read_expect(20'h040, 32'h0001_1001, "quantum keeps bits 16:0");
    write_ok(20'h040, 32'h0001_0000, "default quantum");

    // Read-only registers ignore writes
    write_ok(A_ID, 32'h0, "write to ID");
    read_expect(A_ID, 32'h5453_4831, "ID after a write");
    write_ok(A_VERSION, 32'hFFFF_FFFF, "write to VERSION");
    read_expect(A_VERSION, 32'h0001_0000, "VERSION after a write");

    // STATUS.idle needs quiesce
    write_ok(A_CTRL, 32'h2, "quiesce");
    idle <= 1'b1;
    read_expect(A_STATUS, 32'h5, "idle while quiesced, clear done");
    idle <= 1'b0;
    read_expect(A_STATUS, 32'h4, "not idle");
    write_ok(A_CTRL, 32'h4, "CTRL back");
    idle <= 1'b1;
    read_expect(A_STATUS, 32'h4, "idle shows only while quiesced");
    idle <= 1'b0;

    // Unmapped addresses
    foreach (unmapped[i]) begin
      write_expect(unmapped[i], $urandom, SLVERR, "unmapped write");
      read_expect(unmapped[i], 32'h0, "unmapped read");
    end
  endtask

  task automatic test_routes();
    logic [31:0] words [NUM_ROUTE][6];
    for (int e = 0; e < NUM_ROUTE; e++) begin
      for (int w = 0; w < 6; w++) begin
        words[e][w] = $urandom;
        write_ok(A_ROUTE + 20'(32 * e + 4 * w), words[e][w], "route write");
      end
    end
    for (int e = 0; e < NUM_ROUTE; e++) begin
      read_expect(A_ROUTE + 20'(32 * e), words[e][0], "route MAC_LO");
      read_expect(A_ROUTE + 20'(32 * e + 4), words[e][1] & 32'hFFFF, "route MAC_HI");
      for (int w = 2; w < 6; w++) begin
        read_expect(A_ROUTE + 20'(32 * e + 4 * w), words[e][w], "route IP");
      end
      check(routes[e].mac == {words[e][1][15:0], words[e][0]}, $sformatf("route %0d MAC output", e));
      check(routes[e].ip == {words[e][2], words[e][3], words[e][4], words[e][5]},
            $sformatf("route %0d IP output, word 0 first on the wire", e));
    end
  endtask

  task automatic test_counters();
    pulse_counters(300);
    for (int n = 0; n < NUM_CNT; n++) begin
      check_counter(n, "counter after events");
    end
    for (int n = 0; n < NUM_CNT; n += 5) begin
      write_ok(A_COUNTER + 20'(4 * n), $urandom, "counter clear");
      exp_count[n] = 0;
      check_counter(n, "counter after clear");
    end
    pulse_counters(40);
    for (int n = 0; n < NUM_CNT; n++) begin
      check_counter(n, "counter after more events");
    end
  endtask

  task automatic test_cq_setup();
    setup_cq(0, 2, 1'b1, 48'h0012_3456_7840, 48'h00FE_E000_0034);
    setup_cq(1, 3, 1'b1, 48'h0000_8000_0000, 48'h00FE_E000_1000);
    setup_cq(2, 1, 1'b1, 48'h0000_9000_0000, 48'h00FE_E000_207C);
    setup_cq(3, 15, 1'b1, 48'hABCD_0000_0000, 48'h8000_0000_0010);
    setup_cq(15, 4, 1'b0, 48'h0, 48'h0);
    for (int c = 0; c < NUM_CQ; c++) begin
      read_expect(A_CQ + 20'(32 * c + 12), 32'h0, "CI after setup");
    end
  endtask

  stage_t stage17;

  task automatic test_modify();
    stage_t s;
    logic [3:0] status;
    logic [31:0] data;

    // QP 17 from RESET to RTS: the whole context is written
    scramble_ctx(17, QPS_RESET);
    stage17 = random_stage(1, 0, 4);
    write_stage(stage17);
    exp_ctx[17] = opened_ctx(stage17, QPS_RTS);
    modify_expect(17, QPS_RTS, MOD_OK, "RESET to RTS");
    check(last_mask == CTX_MASK_ALL, "RESET to RTS writes every byte");
    cq_reserved[0] += 1;
    check_reserved("QP-error CQE reserved");

    // Bad configurations leave the context alone
    scramble_ctx(40, QPS_RESET);
    s = random_stage(1, 0, 3);
    s.mtu = 2'd3;
    write_stage(s);
    modify_expect(40, QPS_INIT, MOD_BAD_CONFIG, "MTU code 3");
    s = random_stage(1, 0, 0);
    write_stage(s);
    modify_expect(40, QPS_INIT, MOD_BAD_CONFIG, "empty send queue");
    s = random_stage(1, 15, 3);
    write_stage(s);
    modify_expect(40, QPS_INIT, MOD_BAD_CONFIG, "receive CQ not valid");
    s = random_stage(15, 0, 3);
    write_stage(s);
    modify_expect(40, QPS_INIT, MOD_BAD_CONFIG, "send CQ not valid");
    s = random_stage(1, 0, 3);
    s.rto_us = '0;
    write_stage(s);
    modify_expect(40, QPS_INIT, MOD_BAD_CONFIG, "zero RTO");
    check_reserved("no reservation on refusal");

    // Receive CQ 2 has two entries: two QPs open, the third is refused
    for (int q = 30; q <= 32; q++) begin
      scramble_ctx(q, QPS_RESET);
      s = random_stage(1, 2, 2);
      write_stage(s);
      if (q < 32) begin
        exp_ctx[q] = opened_ctx(s, QPS_INIT);
        modify_expect(q, QPS_INIT, MOD_OK, "RESET to INIT");
        cq_reserved[2] += 1;
      end else begin
        modify_expect(q, QPS_INIT, MOD_CQ_FULL, "receive CQ full");
      end
    end
    check_reserved("QP-error CQEs on CQ 2");

    // Illegal transitions
    modify_expect(17, QPS_INIT, MOD_BAD_STATE, "RTS to INIT");
    modify_expect(17, QPS_RTR, MOD_BAD_STATE, "RTS to RTR");
    modify_expect(17, QPS_RTS, MOD_BAD_STATE, "RTS to RTS");
    modify_expect(40, QPS_ERROR, MOD_BAD_STATE, "RESET to ERROR");
    modify_expect(40, QPS_RESET, MOD_BAD_STATE, "RESET to RESET");
    modify_expect(40, 5, MOD_BAD_STATE, "undefined state");
    modify_expect(30, QPS_RTS, MOD_BAD_STATE, "INIT to RTS");
    modify_expect(30, QPS_RESET, MOD_BAD_STATE, "INIT to RESET");

    // State steps touch the state only
    exp_ctx[30].db.state = QPS_RTR;
    modify_expect(30, QPS_RTR, MOD_OK, "INIT to RTR");
    check(last_mask == CTX_MASK_DB, "INIT to RTR writes the db group only");
    exp_ctx[30].db.state = QPS_RTS;
    modify_expect(30, QPS_RTS, MOD_OK, "RTR to RTS");

    // A QP number above 1023
    write_ok(A_QP_CMD, 32'h8003_0411, "QP_CMD with a bad QP");
    read_expect(A_QP_CMD_STATUS, {24'h0, 4'(MOD_BAD_QP), 4'h0}, "bad QP status");

    // To ERROR through the path manager; a command meanwhile is busy, a doorbell is served,
    // and a doorbell or post of the QP itself is ignored as one after the move
    err_hold = 1'b1;
    qp_command(30, QPS_ERROR, 1'b1);
    repeat (30) @(posedge i_clk);
    read_expect(A_QP_CMD_STATUS, {24'h0, 4'(MOD_BAD_QP), 4'h1},
                "busy until the error request is taken, last status kept");
    read_expect(A_STATUS, 32'h6, "STATUS shows the modify busy");
    qp_command(31, QPS_RTR, 1'b1);
    read_expect(A_QP_CMD_STATUS, {24'h0, 4'(MOD_BUSY), 4'h1}, "second command refused busy");
    send_doorbell(40, 1, OKAY, 1'b0, "doorbell while a modify waits");
    exp_count[CNT_DB_IGNORED]++;
    send_doorbell(30, int'(exp_ctx[30].db.sq_pi) + 1, OKAY, 1'b0,
                  "doorbell of the QP whose move to ERROR waits");
    exp_count[CNT_DB_IGNORED]++;
    recv_post(30, 1, OKAY, 1'b0, "post on the QP whose move to ERROR waits");
    exp_count[CNT_DB_IGNORED]++;
    check(err_log.size() == 0, "no error request accepted yet");
    err_done_hold = 1'b1;
    err_hold = 1'b0;
    while (err_log.size() == 0) begin
      @(posedge i_clk);
    end
    repeat (30) @(posedge i_clk);
    read_expect(A_QP_CMD_STATUS, {24'h0, 4'(MOD_BUSY), 4'h1},
                "busy until the path manager has written ERROR");
    send_doorbell(30, int'(exp_ctx[30].db.sq_pi) + 1, OKAY, 1'b0,
                  "doorbell of the QP after its request is taken");
    exp_count[CNT_DB_IGNORED]++;
    err_done_hold = 1'b0;
    wait_command(status);
    check(status == MOD_OK, "to ERROR completes OK");
    check(err_log.size() == 1 && err_log[0].qp == 10'd30 && err_log[0].status == ST_FIRMWARE,
          "error request for QP 30 with ST_FIRMWARE");
    check_ctx(30, "to ERROR leaves the context to the path manager");
    check_ctx(31, "refused command did not run");

    // The path manager moves the QP to ERROR; the flush is not done yet
    ctx_mem[30] = exp_ctx[30];
    exp_ctx[30].db.state = QPS_ERROR;
    ctx_mem[30] = exp_ctx[30];
    modify_expect(30, QPS_RESET, MOD_FLUSH_PENDING, "ERROR to RESET before the flush");
    exp_ctx[30].db.state = QPS_ERROR;

    // ERROR to ERROR goes to the path manager again
    exp_ctx[31].db.state = QPS_ERROR;
    ctx_mem[31] = exp_ctx[31];
    modify_expect(31, QPS_ERROR, MOD_OK, "ERROR to ERROR");
    check(err_log.size() == 2 && err_log[1].qp == 10'd31, "second error request");

    // Context read
    write_ok(A_QP_CMD, 32'h0000_0011, "read QP 17");
    wait_command(status);
    check(status == MOD_OK, "context read status");
    for (int w = 0; w < CTX_BYTES / 4; w++) begin
      read_expect(A_CTX_READ + 20'(4 * w), ctx_mem[17][32*w+:32], "CTX_READ word");
    end
    write_ok(A_CTX_READ, 32'hFFFF_FFFF, "write to CTX_READ is ignored");
    read_expect(A_CTX_READ, ctx_mem[17][31:0], "CTX_READ after a write");
  endtask

  task automatic test_send_doorbells();
    // QP 17: RTS, send queue of 16, send CQ 1 of 8 entries
    exp_ctx[17].db.sq_pi = 16'd3;
    send_doorbell(17, 3, OKAY, 1'b1, "doorbell 0 to 3");
    cq_reserved[1] += 3;
    check_reserved("send CQEs reserved");

    send_doorbell(17, 3, OKAY, 1'b0, "doorbell with no new work");

    send_doorbell(17, 3 + 17, SLVERR, 1'b0, "doorbell past the ring size");
    exp_count[CNT_DB_REFUSED]++;

    send_doorbell(17, 9, SLVERR, 1'b0, "doorbell the send CQ cannot cover");
    exp_count[CNT_DB_REFUSED]++;
    check_reserved("refused doorbell reserves nothing");

    exp_ctx[17].db.sq_pi = 16'd8;
    send_doorbell(17, 8, OKAY, 1'b1, "doorbell fills the send CQ");
    cq_reserved[1] += 5;
    check_reserved("send CQ full");

    // Six CQEs written, firmware consumes four
    cq_pi[1] <= 16'd6;
    @(posedge i_clk);
    write_ci(1, 4, "CI advance by 4");
    write_ci(1, 2, "CI going backwards");
    write_ci(1, 7, "CI beyond PI");
    write_ci(1, 6, "CI up to PI");
    check(cq_ci[1] == 6 && cq_reserved[1] == 2, "model agrees with the CI rule");
    read_expect(A_CQ + 20'(32 + 16), 32'd6, "PI read-back");

    exp_ctx[17].db.sq_pi = 16'd14;
    send_doorbell(17, 14, OKAY, 1'b1, "doorbell after CQ space returned");
    cq_reserved[1] += 6;
    check_reserved("after second fill");

    // Doorbells to QPs not in RTS are ignored
    send_doorbell(40, 5, OKAY, 1'b0, "doorbell in RESET");
    exp_count[CNT_DB_IGNORED]++;
    send_doorbell(31, 5, OKAY, 1'b0, "doorbell in ERROR");
    exp_count[CNT_DB_IGNORED]++;

    // Producer index wrap
    scramble_ctx(50, QPS_RESET);
    write_stage(random_stage(3, 3, 5));
    exp_ctx[50] = ctx_t'(ctx_mem[50]);
    begin
      stage_t s50;
      s50 = random_stage(3, 3, 5);
      write_stage(s50);
      exp_ctx[50] = opened_ctx(s50, QPS_RTS);
      modify_expect(50, QPS_RTS, MOD_OK, "QP 50 to RTS");
      cq_reserved[3] += 1;
    end
    exp_ctx[50].db.sq_pi = 16'hFFFE;
    ctx_mem[50] = exp_ctx[50];
    exp_ctx[50].db.sq_pi = 16'h0002;
    send_doorbell(50, 2, OKAY, 1'b1, "doorbell across the index wrap");
    cq_reserved[3] += 4;
    check_reserved("wrap reservation");
  endtask

  task automatic test_recv_posts();
    // QP 17 receives on CQ 0 (4 entries, one held for the QP-error CQE)
    exp_ctx[17].db.rq_posted = 12'd2;
    recv_post(17, 2, OKAY, 1'b1, "post 2");
    cq_reserved[0] += 2;
    recv_post(17, 2, SLVERR, 1'b0, "post past the receive CQ");
    exp_count[CNT_DB_REFUSED]++;
    exp_ctx[17].db.rq_posted = 12'd3;
    recv_post(17, 1, OKAY, 1'b1, "post 1 fills the CQ");
    cq_reserved[0] += 1;
    recv_post(17, 0, OKAY, 1'b0, "post 0");
    check_reserved("receive reservations");

    // RESET and ERROR ignore posts, INIT takes them
    recv_post(40, 3, OKAY, 1'b0, "post in RESET");
    exp_count[CNT_DB_IGNORED]++;
    recv_post(31, 3, OKAY, 1'b0, "post in ERROR");
    exp_count[CNT_DB_IGNORED]++;
    begin
      stage_t s;
      scramble_ctx(60, QPS_RESET);
      s = random_stage(3, 3, 2);
      write_stage(s);
      exp_ctx[60] = opened_ctx(s, QPS_INIT);
      modify_expect(60, QPS_INIT, MOD_OK, "QP 60 to INIT");
      cq_reserved[3] += 1;
    end
    exp_ctx[60].db.rq_posted = 12'd100;
    recv_post(60, 100, OKAY, 1'b1, "post in INIT");
    cq_reserved[3] += 100;

    // More than 2,047 outstanding slots is refused
    exp_ctx[60].resp.rq_consumed = 12'd100 - 12'd1952;
    ctx_mem[60] = exp_ctx[60];
    exp_ctx[60].db.rq_posted = 12'd195;
    recv_post(60, 95, OKAY, 1'b1, "post up to 2,047 outstanding");
    cq_reserved[3] += 95;
    recv_post(60, 1, SLVERR, 1'b0, "post past 2,047 outstanding");
    exp_count[CNT_DB_REFUSED]++;
    check_reserved("INIT posts");
  endtask

  // ERROR to RESET after the flush: the context is zeroed and the CQEs the
  // QP still holds are released (CQ 3 has plenty reserved by now)
  task automatic test_reset_qp();
    int reserved_before;
    exp_ctx[30] = ctx_t'(ctx_mem[30]);
    exp_ctx[30].db.state = QPS_ERROR;
    exp_ctx[30].cmpl.flush_done = 1'b1;
    exp_ctx[30].cmpl.err_cqe_used = 1'b0;
    exp_ctx[30].db.err_cqe_reserved = 1'b1;
    exp_ctx[30].db.rq_posted = 12'd5;
    exp_ctx[30].resp.rq_consumed = 12'd4;
    exp_ctx[30].db.sq_pi = 16'd7;
    exp_ctx[30].inflight.sq_done = 16'd6;
    exp_ctx[30].cfg.recv_cq = 4'd3;
    exp_ctx[30].cfg.send_cq = 4'd3;
    ctx_mem[30] = exp_ctx[30];
    reserved_before = cq_reserved[3];
    check(reserved_before > 10, "CQ 3 holds reservations before the release");
    cq_reserved[3] = reserved_before - 2 - 1;
    exp_ctx[30] = '0;
    modify_expect(30, QPS_RESET, MOD_OK, "ERROR to RESET");
    check(last_mask == CTX_MASK_ALL, "ERROR to RESET writes every byte");
    check_reserved("reservations released at RESET");

    // An error CQE already used is not released, and the receive side can wrap
    exp_ctx[31] = ctx_t'(ctx_mem[31]);
    exp_ctx[31].db.state = QPS_ERROR;
    exp_ctx[31].cmpl.flush_done = 1'b1;
    exp_ctx[31].cmpl.err_cqe_used = 1'b1;
    exp_ctx[31].db.err_cqe_reserved = 1'b1;
    exp_ctx[31].db.rq_posted = 12'd2;
    exp_ctx[31].resp.rq_consumed = 12'd4095;
    exp_ctx[31].db.sq_pi = 16'd1;
    exp_ctx[31].inflight.sq_done = 16'd65535;
    exp_ctx[31].cfg.recv_cq = 4'd3;
    exp_ctx[31].cfg.send_cq = 4'd1;
    ctx_mem[31] = exp_ctx[31];
    cq_reserved[3] -= 3;
    cq_reserved[1] -= 2;
    exp_ctx[31] = '0;
    modify_expect(31, QPS_RESET, MOD_OK, "ERROR to RESET with wrapped counts");
    check_reserved("wrapped releases");

    // Nothing left to release
    exp_ctx[32] = '0;
    exp_ctx[32].db.state = QPS_ERROR;
    exp_ctx[32].cmpl.flush_done = 1'b1;
    exp_ctx[32].cfg.recv_cq = 4'd1;
    exp_ctx[32].cfg.send_cq = 4'd1;
    ctx_mem[32] = exp_ctx[32];
    exp_ctx[32] = '0;
    modify_expect(32, QPS_RESET, MOD_OK, "ERROR to RESET with nothing reserved");
    check_reserved("no release");
  endtask

  // A command runs in the background: a doorbell behind it to the same QP
  // is served after it, and a CI write meanwhile shares the CQ pipeline
  task automatic test_concurrent();
    stage_t s;
    logic [3:0] status;
    scramble_ctx(70, QPS_RESET);
    s = random_stage(3, 3, 6);
    write_stage(s);
    exp_ctx[70] = opened_ctx(s, QPS_RTS);
    cq_pi[3] <= 16'd5;
    qp_command(70, QPS_RTS, 1'b1);
    write_ci(3, 3, "CI write while a command runs", 1'b0);
    cq_reserved[3] += 1;
    exp_ctx[70].db.sq_pi = 16'd9;
    send_doorbell(70, 9, OKAY, 1'b1, "doorbell right behind its QP's command");
    cq_reserved[3] += 9;
    wait_command(status);
    check(status == MOD_OK, "background command status");
    check_reserved("command, CI write and doorbell together");
  endtask

  task automatic test_msi();
    // Not armed: nothing
    cqe_completed(1, 1'b0);
    repeat (40) @(posedge i_clk);
    check(msi_aw_log.size() == 0 && msi_w_log.size() == 0, "no MSI when not armed");

    // Armed: one MSI, then disarmed
    write_ok(A_CQ + 20'(32 + 20), 32'h1, "arm CQ 1");
    read_expect(A_CQ + 20'(32 + 20), 32'h1, "CQ 1 armed");
    cqe_completed(1, 1'b0);
    cqe_completed(1, 1'b0);
    expect_msi(1, "CQ 1");
    exp_count[CNT_MSI_SENT]++;
    read_expect(A_CQ + 20'(32 + 20), 32'h0, "CQ 1 disarmed");

    // Lane 13 of the beat and a high address
    write_ok(A_CQ + 20'(20), 32'h1, "arm CQ 0");
    cqe_completed(0, 1'b0);
    expect_msi(0, "CQ 0");
    exp_count[CNT_MSI_SENT]++;
    write_ok(A_CQ + 20'(32 * 3 + 20), 32'h1, "arm CQ 3");
    cqe_completed(3, 1'b0);
    expect_msi(3, "CQ 3");
    exp_count[CNT_MSI_SENT]++;

    // Disarm by writing 0
    write_ok(A_CQ + 20'(32 * 2 + 20), 32'h1, "arm CQ 2");
    write_ok(A_CQ + 20'(32 * 2 + 20), 32'h0, "disarm CQ 2");
    cqe_completed(2, 1'b0);
    repeat (40) @(posedge i_clk);
    check(msi_aw_log.size() == 0, "no MSI after disarm");

    // A CQE error sets sticky bit 0 and sends nothing
    write_ok(A_CQ + 20'(32 * 2 + 20), 32'h1, "arm CQ 2");
    cqe_completed(2, 1'b1);
    repeat (40) @(posedge i_clk);
    check(msi_aw_log.size() == 0, "no MSI for a CQE error");
    read_expect(A_ERR_STICKY, 32'h1, "CQE error sticky");

    // MSI SLVERR sets sticky bit 1
    msi_b_error_next = 1'b1;
    cqe_completed(2, 1'b0);
    expect_msi(2, "CQ 2");
    exp_count[CNT_MSI_SENT]++;
    check(!msi_b_error_next, "MSI error response given");
    read_expect(A_ERR_STICKY, 32'h3, "MSI error sticky");
    write_ok(A_ERR_STICKY, 32'h1, "clear bit 0");
    read_expect(A_ERR_STICKY, 32'h2, "bit 1 stays");
    write_ok(A_ERR_STICKY, 32'h2, "clear bit 1");
    read_expect(A_ERR_STICKY, 32'h0, "sticky clear");

    // Two CQs armed, completions back to back: two MSIs
    write_ok(A_CQ + 20'(32 + 20), 32'h1, "arm CQ 1");
    write_ok(A_CQ + 20'(32 * 3 + 20), 32'h1, "arm CQ 3");
    cqe_completed(3, 1'b0);
    cqe_completed(1, 1'b0);
    repeat (60) @(posedge i_clk);
    check(msi_aw_log.size() == 2 && msi_w_log.size() == 2, "two MSIs for two armed CQs");
    if (msi_aw_log.size() == 2) begin
      check((msi_aw_log[0].addr == {cq_msi[3][ADDR_W-1:6], 6'd0} && msi_aw_log[1].addr == {cq_msi[1][ADDR_W-1:6], 6'd0})
            || (msi_aw_log[0].addr == {cq_msi[1][ADDR_W-1:6], 6'd0} && msi_aw_log[1].addr == {cq_msi[3][ADDR_W-1:6], 6'd0}),
            "MSI addresses of CQ 1 and CQ 3");
    end
    msi_aw_log.delete();
    msi_w_log.delete();
    exp_count[CNT_MSI_SENT] += 2;
  endtask

  // Every CQ armed and completed while write responses are held: four MSIs
  // go out, and each response lets one more go
  task automatic test_msi_limit();
    int aw_before;
    aw_before = msi_aw_count;
    msi_out_max = msi_aw_count - msi_b_count;
    msi_b_hold = 1'b1;
    for (int c = 0; c < NUM_CQ; c++) begin
      write_ok(A_CQ + 20'(32 * c + 20), 32'h1, "arm for the MSI limit");
    end
    for (int c = 0; c < NUM_CQ; c++) begin
      cqe_completed(c, 1'b0);
    end
    repeat (100) @(posedge i_clk);
    check(msi_aw_count - aw_before == 4,
          $sformatf("four MSIs out while responses are held, saw %0d", msi_aw_count - aw_before));
    for (int n = 5; n <= NUM_CQ; n++) begin
      msi_b_hold = 1'b0;
      wait (msi_b_valid);
      msi_b_hold = 1'b1;
      repeat (40) @(posedge i_clk);
      check(msi_aw_count - aw_before == n,
            $sformatf("one more MSI per response, %0d out of %0d expected", msi_aw_count - aw_before, n));
    end
    msi_b_hold = 1'b0;
    repeat (100) @(posedge i_clk);
    check(msi_out_max == 4, $sformatf("at most four MSIs awaiting a response, saw %0d", msi_out_max));
    check(msi_aw_count - aw_before == NUM_CQ && msi_b_count == msi_aw_count,
          "every MSI sent and answered");
    msi_aw_log.delete();
    msi_w_log.delete();
    exp_count[CNT_MSI_SENT] += NUM_CQ;
  endtask

  // STATUS.idle under quiesce reads 0 while an MSI is due or awaits its
  // response, and while a qp_modify command runs. It follows by two cycles.
  task automatic test_idle();
    logic [3:0] status;
    write_ok(A_CTRL, 32'h6, "quiesce");
    idle <= 1'b1;
    read_expect(A_STATUS, 32'h5, "idle under quiesce");

    msi_b_hold = 1'b1;
    write_ok(A_CQ + 20'(32 * 5 + 20), 32'h1, "arm CQ 5");
    cqe_completed(5, 1'b0);
    repeat (3) @(posedge i_clk);
    read_expect(A_STATUS, 32'h4, "not idle while an MSI is due");
    repeat (40) @(posedge i_clk);
    check(msi_aw_log.size() == 1, "MSI sent under quiesce");
    read_expect(A_STATUS, 32'h4, "not idle while the MSI awaits its response");
    msi_b_hold = 1'b0;
    repeat (20) @(posedge i_clk);
    read_expect(A_STATUS, 32'h5, "idle once the MSI response is back");
    msi_aw_log.delete();
    msi_w_log.delete();
    exp_count[CNT_MSI_SENT]++;

    exp_ctx[31].db.state = QPS_ERROR;
    ctx_mem[31] = exp_ctx[31];
    err_done_hold = 1'b1;
    qp_command(31, QPS_ERROR, 1'b1);
    read_expect(A_STATUS, 32'h6, "not idle while a command runs");
    repeat (40) @(posedge i_clk);
    read_expect(A_STATUS, 32'h6, "not idle until the path manager is done");
    err_done_hold = 1'b0;
    wait_command(status);
    check(status == MOD_OK, "command under quiesce completes");
    read_expect(A_STATUS, 32'h5, "idle again after the command");
    write_ok(A_CTRL, 32'h4, "quiesce off");
    idle <= 1'b0;
  endtask

  // Address bits 1:0 are ignored on every register, the context window included
  task automatic test_low_address_bits();
    logic [31:0] value;
    logic [3:0] status;
    int writes_before;
    for (int b = 1; b < 4; b++) begin
      value = $urandom;
      write_ok(A_SRC_IPV4 + 20'(b), value, "SRC_IPV4 at an unaligned address");
      read_expect(A_SRC_IPV4 + 20'((b + 1) % 4), value, "SRC_IPV4 read at an unaligned address");
      check(cfg.src_ipv4 == value, "SRC_IPV4 output after an unaligned write");
      write_ok(20'h00034 + 20'(b), value, "VLAN at an unaligned address");
      read_expect(20'h00034 + 20'(4 - b), value & 32'hFFF, "VLAN read at an unaligned address");
      write_ok(20'h00044 + 20'(b), value, "RTO_LEAD at an unaligned address");
      read_expect(20'h00044 + 20'(b), value & 32'hFFFF, "RTO_LEAD read at an unaligned address");
      check(cfg.rto_lead_ticks == value[15:0], "RTO_LEAD output after an unaligned write");
      write_ok(A_QP_CFG + 20'(8 + b), value, "QP_CFG2 at an unaligned address");
      read_expect(A_QP_CFG + 20'(8 + 4 - b), value, "QP_CFG2 read at an unaligned address");
      write_ok(A_QP_SQ_PSN + 20'(b), value, "QP_SQ_PSN at an unaligned address");
      read_expect(A_QP_SQ_PSN + 20'(b), value & 32'hFF_FFFF, "QP_SQ_PSN read at an unaligned address");
      write_ok(A_QP_RQ_PSN + 20'(b), ~value, "QP_RQ_PSN at an unaligned address");
      read_expect(A_QP_RQ_PSN + 20'(4 - b), ~value & 32'hFF_FFFF, "QP_RQ_PSN read at an unaligned address");
      write_ok(A_QP_RATE + 20'(b), value, "QP_RATE at an unaligned address");
      read_expect(A_QP_RATE + 20'(b), value & 32'hFFFF, "QP_RATE read at an unaligned address");
      read_expect(A_COUNTER + 20'(4 * CNT_MSI_SENT + b), 32'(exp_count[CNT_MSI_SENT]),
                  "counter read at an unaligned address");
    end
    write_ok(A_SRC_IPV4, 32'h0, "SRC_IPV4 back");

    // QP_CMD and QP_CMD_STATUS: a bad QP number at 0x1041, then a real command at 0x1043
    modify_expect(40, QPS_RESET, MOD_BAD_STATE, "RESET to RESET before the unaligned commands");
    write_ok(A_QP_CMD + 20'd1, 32'h8003_0411, "QP_CMD with a bad QP at an unaligned address");
    read_expect(A_QP_CMD_STATUS + 20'd2, {24'h0, 4'(MOD_BAD_QP), 4'h0},
                "bad QP status read at an unaligned address");
    writes_before = ctx_writes;
    write_ok(A_QP_CMD + 20'd3, {1'b1, 12'h000, 3'(QPS_RESET), 6'h00, 10'd40},
             "QP_CMD at an unaligned address");
    wait_command(status);
    check(status == MOD_BAD_STATE && ctx_writes == writes_before + 1,
          "command written at an unaligned address runs");
  endtask

  task automatic test_mr();
    logic [31:0] words [8][4];
    lookups_on = 1'b1;
    repeat (20) @(posedge i_clk);
    for (int m = 0; m < 8; m++) begin
      for (int w = 0; w < 4; w++) begin
        words[m][w] = $urandom;
        mr_write(m, w, words[m][w]);
      end
    end
    for (int m = 0; m < 8; m++) begin
      read_expect(A_MR + 20'(16 * m), words[m][0], "MR BASE_LO");
      read_expect(A_MR + 20'(16 * m + 4), words[m][1] & 32'hFFFF, "MR BASE_HI");
      read_expect(A_MR + 20'(16 * m + 8), words[m][2], "MR LENGTH");
      read_expect(A_MR + 20'(16 * m + 12), words[m][3] & 32'hC0FF_FFFF, "MR key word");
    end

    // Rewrites under lookups
    for (int i = 0; i < 40; i++) begin
      mr_write($urandom_range(0, 7), $urandom_range(0, 3), $urandom);
    end
    lookups_on = 1'b0;
    repeat (4) @(posedge i_clk);
    check(lookup_checks > 200, $sformatf("MR lookups checked: %0d", lookup_checks));

    // Entries beyond those written read as invalid
    begin
      logic [31:0] key_word;
      read_word(A_MR + 20'(16 * 200 + 12), key_word);
      check(key_word[31] === 1'b0, "never-written MR entry is invalid");
    end
    write_ok(A_MR + 20'hFF0 + 20'hC, 32'h8000_0001, "last MR entry");
    read_expect(A_MR + 20'hFF0 + 20'hC, 32'h8000_0001, "last MR entry read-back");
  endtask

  task automatic test_reset_in_traffic();
    // A doorbell is in flight when reset comes
    fork
      begin
        logic [1:0] resp;
        axil_write(A_SEND_DB + 20'(4 * 17), 32'd15, resp);
      end
      begin
        do @(posedge i_clk); while (!ctx_req_valid);
        repeat (2) @(posedge i_clk);
      end
    join_any
    disable fork;
    reset_and_first_access(5);
    test_reset_values();
    check_reserved("reservations after reset");
    check(!cq_cfg[1].valid, "CQ table after reset");
  endtask

  // Main sequence
  initial begin
    errors = 0;
    checks = 0;
    cycle = 0;
    model_cycle = 0;
    err_hold = 1'b0;
    lookups_on = 1'b0;
    lookup_checks = 0;
    ctx_writes = 0;
    tb_cnt = '0;
    idle = 1'b0;
    cq_pi = '0;
    cqe_done_valid = 1'b0;
    cqe_done = '0;
    msi_b_hold = 1'b0;
    msi_b_error_next = 1'b0;
    msi_out_max = 0;
    mr_rd_valid = 1'b0;
    mr_rd_idx = '0;
    axil_awaddr = '0;
    axil_wdata = '0;
    axil_wstrb = 4'hF;
    axil_araddr = '0;
    i_rst_n = 1'b0;

    reset_and_first_access(20);
    test_reset_values();
    test_port_registers();
    test_routes();
    test_counters();
    test_cq_setup();
    test_modify();
    test_send_doorbells();
    test_recv_posts();
    test_reset_qp();
    test_concurrent();
    test_msi();
    test_mr();
    check_counter(CNT_DB_IGNORED, "doorbells ignored");
    check_counter(CNT_DB_REFUSED, "doorbells refused");
    test_msi_limit();
    test_idle();
    check_counter(CNT_MSI_SENT, "MSIs sent");
    test_low_address_bits();
    test_reset_in_traffic();

    repeat (10) @(posedge i_clk);
    if (errors == 0 && checks > 500) begin
      $display("TEST PASSED (%0d checks)", checks);
    end else begin
      $error("TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
