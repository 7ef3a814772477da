// Transmit builder testbench: every frame is predicted byte for byte from the wire format.
module tb_tx;

  import tsh_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int LATENCY_1US = 480;
  localparam int LINE_CYCLES_4K = 81;
  localparam int LINE_CYCLES_1K = 22;
  localparam int READ_TAGS = 16;
  localparam int FLUSH_JOB_PKTS = 64;
  localparam int XOFF_START_LIMIT = 4;
  localparam int RANDOM_JOBS = 260;
  localparam int RESET_JOBS = 120;
  localparam int PERF_FRAMES = 160;
  localparam int PERF_WARMUP = 16;
  localparam logic [47:0] POISON_BASE = 48'h7F00_0000_0000;

  // Clock and reset
  logic i_clk;
  logic i_rst_n;
  longint cycle;

  initial begin
    i_clk = 1'b0;
    forever #1 i_clk = !i_clk;
  end

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: test still running after %0d cycles", WATCHDOG_CYCLES);
    end
  end

  // DUT ports
  port_cfg_t              cfg;
  route_t [NUM_ROUTE-1:0] routes;
  logic [NUM_PRIO-1:0]    xoff;
  logic                   job_valid;
  logic                   job_ready;
  tx_job_t                job;
  logic                   ack_valid;
  logic                   ack_ready;
  ack_frame_t             ack;
  logic                   ar_valid;
  logic                   ar_ready;
  mem_a_t                 ar;
  logic                   r_valid;
  logic                   r_ready;
  mem_r_t                 r;
  logic                   tx_tvalid;
  logic                   tx_tready;
  logic [DATA_W-1:0]      tx_tdata;
  logic [KEEP_W-1:0]      tx_tkeep;
  logic                   tx_tlast;
  logic                   loss_valid;
  logic                   loss_ready;
  local_loss_t            loss;
  logic                   err_valid;
  logic                   err_ready;
  err_req_t               err;
  logic                   flush_valid;
  logic                   flush_ready;
  err_req_t               flush;
  logic [QP_W-1:0]        flush_q [$];
  logic                   acked_valid;
  free_req_t              acked;
  logic                   idle;
  cnt_vec_t               cnt;

  tsh_tx u_dut (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_cfg       (cfg),
    .i_routes    (routes),
    .i_xoff      (xoff),
    .i_job_valid (job_valid),
    .o_job_ready (job_ready),
    .i_job       (job),
    .i_ack_valid (ack_valid),
    .o_ack_ready (ack_ready),
    .i_ack       (ack),
    .o_ar_valid  (ar_valid),
    .i_ar_ready  (ar_ready),
    .o_ar        (ar),
    .i_r_valid   (r_valid),
    .o_r_ready   (r_ready),
    .i_r         (r),
    .o_tx_tvalid (tx_tvalid),
    .i_tx_tready (tx_tready),
    .o_tx_tdata  (tx_tdata),
    .o_tx_tkeep  (tx_tkeep),
    .o_tx_tlast  (tx_tlast),
    .o_loss_valid(loss_valid),
    .i_loss_ready(loss_ready),
    .o_loss      (loss),
    .o_err_valid (err_valid),
    .i_err_ready (err_ready),
    .o_err       (err),
    .i_flush_valid(flush_valid),
    .o_flush_ready(flush_ready),
    .i_flush     (flush),
    .i_acked_valid(acked_valid),
    .i_acked     (acked),
    .o_idle      (idle),
    .o_cnt       (cnt)
  );

  // Knobs, changed per phase
  int lat_min;
  int lat_max;
  int r_gap_pct;
  int ar_stall_pct;
  int tready_pct;
  int xoff_on_pct;
  int loss_ready_pct;
  int job_gap_pct;

  // Results
  int errors;
  int frames_checked;
  int data_frames_checked;
  int ack_frames_checked;
  int losses_seen;
  int losses_reset;
  int read_errors_seen;
  int max_xoff_start_age;
  int resets_done;

  task automatic fail(input string msg);
    $error("%s (cycle %0d)", msg, cycle);
    errors++;
  endtask

  // Reference functions
  function automatic logic [7:0] mem_byte(input logic [47:0] addr);
    logic [63:0] h;
    h = {16'h0, addr} * 64'h9E37_79B9_7F4A_7C15;
    return h[39:32] ^ addr[7:0];
  endfunction

  function automatic logic [31:0] crc32_bytes(input byte unsigned data[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[i]) begin
      crc = crc ^ 32'(data[i]);
      for (int b = 0; b < 8; b++) begin
        crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
      end
    end
    return ~crc;
  endfunction

  function automatic void put_be(ref byte unsigned q[$], input logic [127:0] value, input int bytes);
    for (int i = bytes - 1; i >= 0; i--) begin
      q.push_back(value[8*i+:8]);
    end
  endfunction

  // Ethernet, IP and UDP headers for a frame whose transport part is l4_bytes long
  function automatic void put_l234(ref byte unsigned q[$], input port_cfg_t c, input route_t rt,
                                   input logic [2:0] prio, input logic ipv6, input logic [15:0] sport,
                                   input int l4_bytes);
    int udp_len;
    logic [7:0] tos;
    logic [31:0] sum;
    byte unsigned ip[$];
    udp_len = 8 + l4_bytes;
    tos = {c.dscp, 2'b10};
    put_be(q, 128'(rt.mac), 6);
    put_be(q, 128'(c.src_mac), 6);
    put_be(q, 128'h8100, 2);
    put_be(q, 128'({prio, 1'b0, c.vlan_id}), 2);
    if (!ipv6) begin
      put_be(q, 128'h0800, 2);
      put_be(ip, 128'h45, 1);
      put_be(ip, 128'(tos), 1);
      put_be(ip, 128'(udp_len + 20), 2);
      put_be(ip, 128'h0000_4000, 4);
      put_be(ip, 128'h40, 1);
      put_be(ip, 128'd17, 1);
      put_be(ip, 128'h0, 2);
      put_be(ip, 128'(c.src_ipv4), 4);
      put_be(ip, 128'(rt.ip[31:0]), 4);
      sum = 0;
      for (int i = 0; i < 20; i += 2) begin
        sum += {ip[i], ip[i+1]};
      end
      while (sum > 32'hFFFF) begin
        sum = (sum & 32'hFFFF) + (sum >> 16);
      end
      ip[10] = ~sum[15:8];
      ip[11] = ~sum[7:0];
      q = {q, ip};
    end else begin
      put_be(q, 128'h86DD, 2);
      put_be(q, 128'({4'h6, tos, 20'h0}), 4);
      put_be(q, 128'(udp_len), 2);
      put_be(q, 128'd17, 1);
      put_be(q, 128'd64, 1);
      put_be(q, c.src_ipv6, 16);
      put_be(q, rt.ip, 16);
    end
    put_be(q, 128'(sport), 2);
    put_be(q, 128'(c.udp_dport), 2);
    put_be(q, 128'(udp_len), 2);
    put_be(q, 128'h0, 2);
  endfunction

  // Expected frames
  typedef struct {
    byte unsigned bytes[$];
    logic [QP_W-1:0] qp;
    logic [PSN_W-1:0] psn;
    logic retx;
    logic is_ack;
    logic [7:0] opcode;
    int job_id;
  } frame_t;

  frame_t data_exp [NUM_PRIO][$];
  frame_t ack_exp [NUM_PRIO][$];
  frame_t skipped [$];
  logic [QP_W-1:0] err_exp [$];
  logic [PSN_W-1:0] resend_err_exp [$];
  tx_job_t job_q [$];
  int job_id_q [$];
  int job_seq;
  longint job_taken_cycle [int];
  ack_frame_t ack_q [$];
  logic poison [logic [47:0]];

  function automatic frame_t data_frame(input tx_job_t j, input int k);
    frame_t f;
    byte unsigned th[$];
    byte unsigned crc_in[$];
    int mtu;
    int left;
    int len;
    logic first;
    logic last;
    logic imm;
    logic [7:0] opcode;
    logic [31:0] crc;
    mtu = 1024 << j.mtu;
    left = j.bytes_left - k * mtu;
    len = j.probe ? 0 : ((left < mtu) ? left : mtu);
    first = j.wr_first && (k == 0);
    last = (left <= mtu);
    imm = (j.wr_opcode == WR_WRITE_IMM);
    if (j.probe) opcode = OP_PROBE;
    else if (first && last) opcode = imm ? OP_WRITE_ONLY_IMM : OP_WRITE_ONLY;
    else if (first) opcode = OP_WRITE_FIRST;
    else if (last) opcode = imm ? OP_WRITE_LAST_IMM : OP_WRITE_LAST;
    else opcode = OP_WRITE_MIDDLE;

    put_be(th, 128'(opcode), 1);
    put_be(th, 128'({j.path_idx, 1'b0, 1'b0, 4'd1}), 1);
    put_be(th, 128'(len), 2);
    put_be(th, 128'(j.dest_qp), 4);
    put_be(th, 128'(psn_add(j.psn, PSN_W'(k))), 4);
    if (j.probe) begin
      put_be(th, 128'h0, 20);
    end else begin
      put_be(th, 128'(j.remote_addr + 64'(k * mtu)), 8);
      put_be(th, 128'(j.rkey), 4);
      put_be(th, 128'(j.msg_length), 4);
      put_be(th, 128'((last && imm) ? j.imm : 32'h0), 4);
    end
    crc_in = th;
    for (int b = 0; b < len; b++) begin
      crc_in.push_back(mem_byte(j.local_addr + 48'(k * mtu + b)));
    end
    crc = crc32_bytes(crc_in);

    put_l234(f.bytes, cfg, routes[j.route], j.prio, j.ipv6, j.sport, 32 + len + 4);
    f.bytes = {f.bytes, crc_in};
    put_be(f.bytes, 128'({crc[7:0], crc[15:8], crc[23:16], crc[31:24]}), 4);
    f.qp = j.qp;
    f.psn = psn_add(j.psn, PSN_W'(k));
    f.retx = j.retx;
    f.is_ack = 1'b0;
    f.opcode = opcode;
    f.job_id = -1;
    return f;
  endfunction

  function automatic frame_t ack_frame(input ack_frame_t a);
    frame_t f;
    byte unsigned crc_in[$];
    logic [31:0] crc;
    put_be(crc_in, 128'(a.opcode), 1);
    put_be(crc_in, 128'({a.path_idx, a.ecn_echo, 1'b0, 4'd1}), 1);
    put_be(crc_in, 128'h0, 2);
    put_be(crc_in, 128'(a.dest_qp), 4);
    put_be(crc_in, 128'(a.ack_psn), 4);
    put_be(crc_in, 128'(a.epsn), 4);
    put_be(crc_in, 128'(a.credit_limit), 4);
    put_be(crc_in, 128'(a.syndrome), 1);
    put_be(crc_in, 128'h0, 11);
    for (int i = 0; i < 32; i++) begin
      crc_in.push_back(a.bitmap[8*i+:8]);
    end
    crc = crc32_bytes(crc_in);
    put_l234(f.bytes, cfg, routes[a.route], a.prio, a.ipv6, a.sport, 32 + 32 + 4);
    f.bytes = {f.bytes, crc_in};
    put_be(f.bytes, 128'({crc[7:0], crc[15:8], crc[23:16], crc[31:24]}), 4);
    f.qp = a.qp;
    f.psn = '0;
    f.retx = 1'b0;
    f.is_ack = 1'b1;
    f.opcode = a.opcode;
    f.job_id = -1;
    return f;
  endfunction

  // Jobs and their expected frames
  logic [PSN_W-1:0] next_psn;

  function automatic int job_packets(input tx_job_t j);
    int mtu;
    int total;
    mtu = 1024 << j.mtu;
    if (j.probe) return 1;
    total = (j.bytes_left + mtu - 1) / mtu;
    if (total == 0) total = 1;
    return (j.npkts < total) ? j.npkts : total;
  endfunction

  // Read rule: a job's payload, min(npkts x MTU, bytes_left) bytes from
  // local_addr, is read in address order by reads that end at the next 4 KB
  // boundary or at the end of the payload. A job dropped at the input (its QP
  // failed or is being flushed) gets no read.
  typedef struct {
    logic [47:0] addr;
    int beats;
  } exp_read_t;

  typedef struct {
    int job_id;
    logic may_skip;
    int matched;
    exp_read_t reads[$];
  } job_reads_t;

  job_reads_t exp_reads [$];
  int reads_checked;
  int multi_packet_reads;

  function automatic void expect_reads(input tx_job_t j, input int id, input logic may_skip);
    job_reads_t jr;
    longint mtu;
    longint payload;
    logic [47:0] addr;
    logic [47:0] stop;
    logic [47:0] boundary;
    logic [47:0] read_end;
    exp_read_t rd;
    mtu = 1024 << j.mtu;
    payload = longint'(j.npkts) * mtu;
    if (longint'(j.bytes_left) < payload) payload = longint'(j.bytes_left);
    if (j.probe) payload = 0;
    jr.job_id = id;
    jr.may_skip = may_skip;
    jr.matched = 0;
    addr = j.local_addr;
    stop = j.local_addr + 48'(payload);
    while (addr < stop) begin
      boundary = {addr[47:12] + 36'd1, 12'h000};
      read_end = (boundary < stop) ? boundary : stop;
      rd.addr = {addr[47:6], 6'h0};
      rd.beats = int'((read_end - rd.addr + 48'd63) >> 6);
      jr.reads.push_back(rd);
      addr = read_end;
    end
    if (jr.reads.size() > 0) exp_reads.push_back(jr);
  endfunction

  function automatic logic qp_dropping(input logic [QP_W-1:0] qp);
    foreach (err_exp[i]) if (err_exp[i] == qp) return 1'b1;
    foreach (flush_q[i]) if (flush_q[i] == qp) return 1'b1;
    return flush_valid && (flush.qp == qp);
  endfunction

  task automatic check_read(input logic [47:0] addr, input int beats);
    reads_checked++;
    while (exp_reads.size() > 0 && exp_reads[0].matched == 0 && exp_reads[0].may_skip
           && (exp_reads[0].reads[0].addr != addr || exp_reads[0].reads[0].beats != beats)) begin
      void'(exp_reads.pop_front());
    end
    if (exp_reads.size() == 0) begin
      fail($sformatf("read of %0d beats at 0x%012h that no job asks for", beats, addr));
      return;
    end
    if (exp_reads[0].reads[0].addr != addr || exp_reads[0].reads[0].beats != beats) begin
      fail($sformatf("read of %0d beats at 0x%012h, expected %0d beats at 0x%012h", beats, addr,
                     exp_reads[0].reads[0].beats, exp_reads[0].reads[0].addr));
    end
    void'(exp_reads[0].reads.pop_front());
    exp_reads[0].matched++;
    if (exp_reads[0].reads.size() == 0) void'(exp_reads.pop_front());
  endtask

  // A job whose packet bad_pkt has a poisoned beat: that packet and the rest
  // of the job must not be sent, and one read error is reported.
  task automatic queue_job(input tx_job_t j, input int bad_pkt);
    int n;
    frame_t f;
    n = job_packets(j);
    for (int k = 0; k < n; k++) begin
      if (bad_pkt >= 0 && k >= bad_pkt) begin
        break;
      end
      f = data_frame(j, k);
      f.job_id = job_seq;
      data_exp[j.prio].push_back(f);
    end
    if (bad_pkt >= 0 && bad_pkt < n) begin
      err_exp.push_back(j.qp);
    end
    job_q.push_back(j);
    job_id_q.push_back(job_seq);
    job_seq++;
  endtask

  function automatic tx_job_t base_job();
    tx_job_t j;
    j = '0;
    j.qp = QP_W'($urandom);
    j.prio = 3'($urandom);
    j.ipv6 = 1'($urandom);
    j.mtu = mtu_e'($urandom_range(0, 2));
    j.route = ROUTE_W'($urandom);
    j.sport = 16'($urandom);
    j.dest_qp = 16'($urandom);
    j.path_idx = PATH_W'($urandom);
    j.rkey = $urandom;
    j.imm = $urandom;
    j.retx = ($urandom_range(0, 9) == 0);
    j.wr_opcode = ($urandom_range(0, 1) == 1) ? WR_WRITE_IMM : WR_WRITE;
    j.sq_idx = 16'($urandom);
    return j;
  endfunction

  // One WR cut into one to three jobs, as the scheduler would
  task automatic queue_wr(input int length, input logic [47:0] local_addr, input int bad_pkt,
                          input tx_job_t proto);
    tx_job_t j;
    int mtu;
    int total;
    int done;
    int take;
    logic [PSN_W-1:0] wr_psn;
    j = proto;
    mtu = 1024 << j.mtu;
    total = (length + mtu - 1) / mtu;
    if (total == 0) total = 1;
    wr_psn = next_psn;
    next_psn = psn_add(next_psn, PSN_W'(total));
    j.msg_length = length;
    j.remote_addr = {$urandom, $urandom};
    done = 0;
    while (done < total) begin
      take = $urandom_range(1, total - done);
      if ($urandom_range(0, 1) == 0) take = total - done;
      j.psn = psn_add(wr_psn, PSN_W'(done));
      j.npkts = 8'(take);
      j.wr_first = (done == 0);
      j.bytes_left = length - done * mtu;
      j.local_addr = local_addr + 48'(done * mtu);
      j.remote_addr = proto.remote_addr + 64'(done * mtu);
      queue_job(j, (bad_pkt >= done && bad_pkt < done + take) ? bad_pkt - done : -1);
      if (bad_pkt >= done && bad_pkt < done + take) begin
        break;
      end
      done += take;
    end
  endtask

  task automatic random_wr(input int bad_pct);
    tx_job_t proto;
    int mtu;
    int length;
    int bad_pkt;
    int total;
    int sel;
    logic [47:0] local_addr;
    proto = base_job();
    proto.remote_addr = {$urandom, $urandom};
    mtu = 1024 << proto.mtu;
    sel = $urandom_range(0, 9);
    if (sel == 0) length = 0;
    else if (sel <= 2) length = $urandom_range(1, 200);
    else if (sel <= 4) length = mtu * $urandom_range(1, 3);
    else length = $urandom_range(1, 4 * mtu);
    total = (length + mtu - 1) / mtu;
    if (total == 0) total = 1;
    bad_pkt = -1;
    if (length > 0 && $urandom_range(0, 99) < bad_pct) begin
      bad_pkt = $urandom_range(0, total - 1);
      // A bad resend is settled by the path manager, and a directed case
      // covers it
      proto.retx = 1'b0;
    end
    if ($urandom_range(0, 3) == 0) begin
      local_addr = {16'h0, 20'($urandom), 12'h000} - 48'($urandom_range(1, 200));
    end else begin
      local_addr = {8'h0, 40'({$urandom, $urandom})};
    end
    // The poisoned beat may also cover the edge of a neighbouring packet, so
    // the first packet that reads it is the one that fails.
    if (bad_pkt >= 0) begin
      logic [47:0] bad_addr;
      int bad_len;
      local_addr = POISON_BASE + 48'($urandom_range(0, 1 << 20)) * 48'h1_0000 + 48'($urandom_range(0, 63));
      bad_len = ((length - bad_pkt * mtu) < mtu) ? (length - bad_pkt * mtu) : mtu;
      bad_addr = local_addr + 48'(bad_pkt * mtu + $urandom_range(0, bad_len - 1));
      poison[{bad_addr[47:6], 6'h0}] = 1'b1;
      for (int k = 0; k < total; k++) begin
        logic [47:0] first_byte;
        logic [47:0] last_byte;
        first_byte = local_addr + 48'(k * mtu);
        last_byte = first_byte + 48'((((length - k * mtu) < mtu) ? (length - k * mtu) : mtu) - 1);
        if (bad_addr[47:6] >= first_byte[47:6] && bad_addr[47:6] <= last_byte[47:6]) begin
          bad_pkt = k;
          break;
        end
      end
    end
    queue_wr(length, local_addr, bad_pkt, proto);
  endtask

  task automatic random_probe();
    tx_job_t j;
    j = base_job();
    j.probe = 1'b1;
    j.npkts = 8'd1;
    j.psn = next_psn;
    next_psn = psn_add(next_psn, PSN_W'(1));
    queue_job(j, -1);
  endtask

  task automatic random_ack();
    ack_frame_t a;
    a = '0;
    a.qp = QP_W'($urandom);
    a.opcode = ($urandom_range(0, 3) == 0) ? OP_NAK : OP_ACK;
    a.syndrome = (a.opcode == OP_NAK) ? syndrome_e'($urandom_range(1, 4)) : SYN_NONE;
    a.ack_psn = PSN_W'($urandom);
    a.epsn = PSN_W'($urandom);
    a.credit_limit = 16'($urandom);
    a.ecn_echo = 1'($urandom);
    a.bitmap = {8{$urandom}};
    a.ipv6 = 1'($urandom);
    a.prio = 3'($urandom);
    a.path_idx = PATH_W'($urandom);
    a.route = ROUTE_W'($urandom);
    a.sport = 16'($urandom);
    a.dest_qp = 16'($urandom);
    ack_exp[a.prio].push_back(ack_frame(a));
    ack_q.push_back(a);
  endtask

  // Job and ACK drivers
  longint release_cycle;
  longint first_job_cycle;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_valid <= 1'b0;
      ack_valid <= 1'b0;
    end else begin
      if (job_valid && job_ready && first_job_cycle < 0) begin
        first_job_cycle = cycle;
      end
      if (job_valid && job_ready) begin
        job_taken_cycle[job_id_q[0]] = cycle;
        expect_reads(job, job_id_q[0], qp_dropping(job.qp));
        void'(job_q.pop_front());
        void'(job_id_q.pop_front());
      end
      if (job_valid && !job_ready) begin
        job_valid <= 1'b1;
      end else if (job_q.size() > 0 && ($urandom_range(0, 99) >= job_gap_pct)) begin
        job_valid <= 1'b1;
        job       <= job_q[0];
      end else begin
        job_valid <= 1'b0;
      end

      if (ack_valid && ack_ready) begin
        void'(ack_q.pop_front());
      end
      if (ack_valid && !ack_ready) begin
        ack_valid <= 1'b1;
      end else if (ack_q.size() > 0 && ($urandom_range(0, 99) >= job_gap_pct)) begin
        ack_valid <= 1'b1;
        ack       <= ack_q[0];
      end else begin
        ack_valid <= 1'b0;
      end
    end
  end

  // Memory model: in-order reads on one ARID, random latency and gaps
  typedef struct {
    logic [47:0] addr;
    int beats;
    longint due;
  } read_t;

  read_t reads [$];
  int r_beat;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
      reads.delete();
      r_beat = 0;
    end else begin
      if (ar_valid && ar_ready) begin
        read_t rd;
        if (ar.addr[5:0] != 6'h0) fail("read address not beat aligned");
        if ((int'(ar.addr[11:6]) + int'(ar.len)) >= 64) fail("read crosses a 4 KB boundary");
        if (reads.size() >= READ_TAGS) fail($sformatf("read issued with %0d outstanding", reads.size()));
        if (int'(ar.len) >= 16) multi_packet_reads++;
        check_read(ar.addr, int'(ar.len) + 1);
        rd.addr = ar.addr;
        rd.beats = int'(ar.len) + 1;
        rd.due = cycle + longint'($urandom_range(lat_min, lat_max));
        reads.push_back(rd);
      end
      ar_ready <= ($urandom_range(0, 99) >= ar_stall_pct);

      if (r_valid && r_ready) begin
        r_beat++;
        if (r_beat == reads[0].beats) begin
          void'(reads.pop_front());
          r_beat = 0;
        end
      end
      if (r_valid && !r_ready) begin
        r_valid <= 1'b1;
      end else if (reads.size() > 0 && reads[0].due <= cycle && ($urandom_range(0, 99) >= r_gap_pct)) begin
        logic [47:0] beat_addr;
        beat_addr = reads[0].addr + 48'(64 * r_beat);
        r_valid <= 1'b1;
        for (int lane = 0; lane < 64; lane++) begin
          r.data[8*lane+:8] <= mem_byte(beat_addr + 48'(lane));
        end
        r.resp <= poison.exists(beat_addr) ? AXI_SLVERR : AXI_OKAY;
        r.last <= (r_beat == reads[0].beats - 1);
      end else begin
        r_valid <= 1'b0;
      end
    end
  end

  // Pause: per priority on and off for random stretches, plus a forced mask
  int xoff_hold [NUM_PRIO];
  int xoff_age [NUM_PRIO];
  logic [NUM_PRIO-1:0] xoff_force;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      xoff <= '0;
      for (int p = 0; p < NUM_PRIO; p++) begin
        xoff_hold[p] = 0;
      end
    end else begin
      for (int p = 0; p < NUM_PRIO; p++) begin
        if (xoff_force[p]) begin
          xoff[p] <= 1'b1;
        end else if (xoff_hold[p] > 0) begin
          xoff_hold[p]--;
        end else if (xoff_on_pct > 0 && $urandom_range(0, 99) < xoff_on_pct && !xoff[p]) begin
          xoff[p] <= 1'b1;
          xoff_hold[p] = $urandom_range(20, 3000);
        end else begin
          xoff[p] <= 1'b0;
          xoff_hold[p] = $urandom_range(0, 400);
        end
      end
    end
  end

  // MAC receiver
  byte unsigned rx_bytes[$];
  logic in_frame;
  logic prev_valid_stall;
  logic [DATA_W-1:0] prev_data;
  logic [KEEP_W-1:0] prev_keep;
  logic prev_last;
  logic start_seen;
  int frames_rx;
  int cnt_frames;
  int cnt_retx;
  int cnt_loss;
  int cnt_ack;
  int cnt_nak;
  int retx_rx;
  int naks_rx;
  int acks_rx;
  longint frame_start_cycle;
  longint perf_first_cycle;
  longint perf_last_cycle;
  int perf_frames;
  int perf_bytes;

  function automatic logic frames_equal(input frame_t f, input byte unsigned q[$]);
    if (f.bytes.size() != q.size()) return 1'b0;
    foreach (q[i]) begin
      if (f.bytes[i] != q[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic report_diff(input frame_t f, input byte unsigned q[$]);
    int shown;
    shown = 0;
    $display("  expected %0d bytes (qp %0d psn %0d opcode %02x), got %0d bytes", f.bytes.size(), f.qp,
             f.psn, f.opcode, q.size());
    for (int i = 0; i < q.size() && i < f.bytes.size() && shown < 8; i++) begin
      if (f.bytes[i] != q[i]) begin
        $display("  byte %0d: expected %02x got %02x", i, f.bytes[i], q[i]);
        shown++;
      end
    end
  endtask

  // Flushes as the builder saw them. A frame of a job taken before a flush was
  // taken may start at most one cycle after that flush was first presented,
  // because the start that put its first beat on the wire was decided before.
  typedef struct {
    longint shown;
    longint taken;
  } flush_span_t;

  flush_span_t flush_spans [logic [QP_W-1:0]][$];

  // Resends that a cumulative ACK covered. One may still be sent only if its
  // start was decided before the ACK reached the builder.
  frame_t covered_exp [$];
  longint covered_ack_cycle;
  int covered_sent;
  int cnt_covered;
  frame_t flush_dropped [$];
  int watch_rx;
  logic [QP_W-1:0] watch_qp;

  task automatic check_flushed_start(input frame_t f);
    longint taken;
    if (f.job_id < 0 || !job_taken_cycle.exists(f.job_id) || !flush_spans.exists(f.qp)) return;
    taken = job_taken_cycle[f.job_id];
    for (int i = 0; i < flush_spans[f.qp].size(); i++) begin
      if ((flush_spans[f.qp][i].taken < 0 || taken <= flush_spans[f.qp][i].taken)
          && frame_start_cycle > flush_spans[f.qp][i].shown + 1) begin
        fail($sformatf("frame of qp %0d psn %0d started at cycle %0d, its flush was presented at cycle %0d",
                       f.qp, f.psn, frame_start_cycle, flush_spans[f.qp][i].shown));
      end
    end
  endtask

  // Once a flush is taken, no frame of a job of the QP taken so far can follow
  task automatic flush_taken(input logic [QP_W-1:0] qp);
    if (flush_spans.exists(qp) && flush_spans[qp].size() > 0) begin
      flush_spans[qp][flush_spans[qp].size() - 1].taken = cycle;
    end
    for (int p = 0; p < NUM_PRIO; p++) begin
      for (int i = data_exp[p].size() - 1; i >= 0; i--) begin
        if (data_exp[p][i].qp == qp && data_exp[p][i].job_id >= 0 && job_taken_cycle.exists(data_exp[p][i].job_id)) begin
          flush_dropped.push_back(data_exp[p][i]);
          data_exp[p].delete(i);
        end
      end
    end
    for (int i = skipped.size() - 1; i >= 0; i--) begin
      if (skipped[i].qp == qp) begin
        flush_dropped.push_back(skipped[i]);
        skipped.delete(i);
      end
    end
  endtask

  task automatic check_frame(input byte unsigned q[$]);
    int hdr;
    logic [2:0] prio;
    logic [7:0] opcode;
    logic found;
    frames_checked++;
    if (q.size() < 82) begin
      fail($sformatf("runt frame of %0d bytes", q.size()));
      return;
    end
    prio = q[14][7:5];
    hdr = ({q[16], q[17]} == 16'h86DD) ? 66 : 46;
    opcode = q[hdr];
    if (opcode == OP_ACK || opcode == OP_NAK) begin
      ack_frames_checked++;
      if (opcode == OP_NAK) naks_rx++;
      else acks_rx++;
      if (ack_exp[prio].size() == 0) begin
        fail($sformatf("unexpected ACK/NAK frame on priority %0d", prio));
      end else if (!frames_equal(ack_exp[prio][0], q)) begin
        fail($sformatf("ACK/NAK frame mismatch on priority %0d", prio));
        report_diff(ack_exp[prio][0], q);
        void'(ack_exp[prio].pop_front());
      end else begin
        void'(ack_exp[prio].pop_front());
      end
      return;
    end

    // Data: in order per priority; frames skipped over must be reported lost
    data_frames_checked++;
    found = 1'b0;
    for (int i = 0; i < data_exp[prio].size(); i++) begin
      if (frames_equal(data_exp[prio][i], q)) begin
        if (data_exp[prio][i].retx) retx_rx++;
        check_flushed_start(data_exp[prio][i]);
        if (data_exp[prio][i].qp == watch_qp) watch_rx++;
        for (int s = 0; s < i; s++) begin
          skipped.push_back(data_exp[prio][0]);
          void'(data_exp[prio].pop_front());
        end
        void'(data_exp[prio].pop_front());
        found = 1'b1;
        break;
      end
    end
    for (int i = 0; i < covered_exp.size() && !found; i++) begin
      if (frames_equal(covered_exp[i], q)) begin
        if (frame_start_cycle > covered_ack_cycle + 2) begin
          fail($sformatf("resend of qp %0d psn %0d started at cycle %0d, its ACK came at cycle %0d",
                         covered_exp[i].qp, covered_exp[i].psn, frame_start_cycle, covered_ack_cycle));
        end
        retx_rx++;
        covered_sent++;
        covered_exp.delete(i);
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("data frame on priority %0d matches no expected frame (%0d pending)", prio,
                     data_exp[prio].size()));
      if (data_exp[prio].size() > 0) begin
        report_diff(data_exp[prio][0], q);
        void'(data_exp[prio].pop_front());
      end
    end
  endtask

  int reset_edges;
  bit prev_active;

  always @(posedge i_clk) begin
    // Pause age as sampled at this edge, checked before the update
    int age_before [NUM_PRIO];
    for (int p = 0; p < NUM_PRIO; p++) begin
      age_before[p] = xoff_age[p];
      xoff_age[p] = (i_rst_n && xoff[p]) ? xoff_age[p] + 1 : 0;
    end
    reset_edges = i_rst_n ? 0 : reset_edges + 1;
    if (!i_rst_n) begin
      tx_tready        <= 1'b0;
      in_frame         = 1'b0;
      prev_valid_stall = 1'b0;
      start_seen       = 1'b0;
      rx_bytes.delete();
      if (reset_edges > 1 && (tx_tvalid !== 1'b0 || ar_valid !== 1'b0 || loss_valid !== 1'b0
                              || err_valid !== 1'b0))
        fail("a valid output is high during reset");
      if (reset_edges > 1 && (job_ready !== 1'b0 || ack_ready !== 1'b0 || r_ready !== 1'b0))
        fail("a ready output is high during reset");
    end else begin
      // Stream rules
      if (prev_valid_stall) begin
        if (!tx_tvalid) fail("tvalid dropped before tready");
        else if (tx_tdata !== prev_data || tx_tkeep !== prev_keep || tx_tlast !== prev_last)
          fail("transmit beat changed while stalled");
      end
      if (in_frame && !tx_tvalid) fail("tvalid dropped inside a frame");

      // Start of a frame: pause rule
      if (tx_tvalid && !in_frame && !start_seen) begin
        start_seen = 1'b1;
        frame_start_cycle = cycle;
        if (age_before[tx_tdata[8*14+5+:3]] > XOFF_START_LIMIT + 1)
          fail($sformatf("frame of priority %0d started %0d cycles after its XOFF", tx_tdata[8*14+5+:3],
                         age_before[tx_tdata[8*14+5+:3]] - 1));
        if (age_before[tx_tdata[8*14+5+:3]] > max_xoff_start_age)
          max_xoff_start_age = age_before[tx_tdata[8*14+5+:3]];
      end

      if (tx_tvalid && tx_tready) begin
        logic seen_gap;
        seen_gap = 1'b0;
        for (int lane = 0; lane < 64; lane++) begin
          if (tx_tkeep[lane]) begin
            if (seen_gap) fail("tkeep not contiguous from lane 0");
            rx_bytes.push_back(tx_tdata[8*lane+:8]);
          end else begin
            seen_gap = 1'b1;
          end
        end
        if (!tx_tlast && tx_tkeep != '1) fail("partial beat before the last");
        in_frame = !tx_tlast;
        if (tx_tlast) begin
          check_frame(rx_bytes);
          frames_rx++;
          if (perf_frames >= 0) begin
            if (perf_frames == PERF_WARMUP) perf_first_cycle = cycle;
            if (perf_frames > PERF_WARMUP) perf_bytes += rx_bytes.size();
            perf_last_cycle = cycle;
            perf_frames++;
          end
          rx_bytes.delete();
          start_seen = 1'b0;
        end
      end
      prev_valid_stall = tx_tvalid && !tx_tready;
      prev_data = tx_tdata;
      prev_keep = tx_tkeep;
      prev_last = tx_tlast;
      tx_tready <= ($urandom_range(0, 99) < tready_pct);
    end

    // Counters: each strobe is registered at the edge of its event and sampled
    // at the next, so the strobes of the last edge before a reset are sampled
    // at the first edge in reset, which is summed too
    if (i_rst_n || prev_active) begin
      cnt_frames += int'(cnt[CNT_TX_FRAMES]);
      cnt_retx += int'(cnt[CNT_TX_RETX_PKTS]);
      cnt_loss += int'(cnt[CNT_TX_LOCAL_LOSS]);
      cnt_ack += int'(cnt[CNT_ACK_SENT]);
      cnt_nak += int'(cnt[CNT_NAK_SENT]);
      cnt_covered += int'(cnt[CNT_TX_RETX_COVERED]);
    end
    prev_active = i_rst_n;
  end

  // Loss and error reports
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      loss_ready <= 1'b0;
      err_ready  <= 1'b0;
    end else begin
      if (loss_valid && loss_ready) begin
        logic found;
        losses_seen++;
        found = 1'b0;
        if (loss.npkts != 8'd1) fail("local loss of more than one packet");
        foreach (skipped[i]) begin
          if (!found && skipped[i].qp == loss.qp && skipped[i].psn == loss.psn) begin
            skipped.delete(i);
            found = 1'b1;
          end
        end
        for (int p = 0; p < NUM_PRIO && !found; p++) begin
          for (int i = 0; i < data_exp[p].size(); i++) begin
            if (!found && data_exp[p][i].qp == loss.qp && data_exp[p][i].psn == loss.psn) begin
              data_exp[p].delete(i);
              found = 1'b1;
            end
          end
        end
        // Discarded before its QP was flushed, reported after
        foreach (flush_dropped[i]) begin
          if (!found && flush_dropped[i].qp == loss.qp && flush_dropped[i].psn == loss.psn) begin
            flush_dropped.delete(i);
            found = 1'b1;
          end
        end
        if (!found) fail($sformatf("local loss of qp %0d psn %0d that was never expected", loss.qp, loss.psn));
      end
      // A bad resend is answered as the path manager answers a covered one,
      // with no flush
      if (err_valid && err_ready) begin
        read_errors_seen++;
        if (err.status != ST_LOCAL_READ_ERR) fail("read error with the wrong status");
        if (err.resend) begin
          if (resend_err_exp.size() == 0) fail($sformatf("unexpected resend read error for psn %0d", err.psn));
          else if (resend_err_exp[0] != err.psn)
            fail($sformatf("resend read error for psn %0d, expected psn %0d", err.psn, resend_err_exp[0]));
          if (resend_err_exp.size() > 0) void'(resend_err_exp.pop_front());
        end else begin
          flush_q.push_back(err.qp);
          if (err_exp.size() == 0) fail($sformatf("unexpected read error for qp %0d", err.qp));
          else if (err_exp[0] != err.qp) fail($sformatf("read error for qp %0d, expected qp %0d", err.qp, err_exp[0]));
          if (err_exp.size() > 0) void'(err_exp.pop_front());
        end
      end
      loss_ready <= ($urandom_range(0, 99) < loss_ready_pct);
      err_ready  <= ($urandom_range(0, 3) != 0);
    end
  end

  // Path manager model: each read error comes back as a flush of its QP, and
  // directed cases push their own
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_valid <= 1'b0;
      flush       <= '0;
      flush_q.delete();
    end else begin
      if (flush_valid && flush_ready) begin
        flush_taken(flush.qp);
        void'(flush_q.pop_front());
      end
      // The head was popped above, so the next request is at index 0
      flush_valid <= 1'b0;
      if (flush_q.size() > 0) begin
        flush_valid <= 1'b1;
        flush       <= '0;
        flush.qp    <= flush_q[0];
        if (!flush_valid || flush_ready) begin
          flush_spans[flush_q[0]].push_back('{shown: cycle, taken: -1});
        end
      end
    end
  end

  // Helpers
  function automatic int pending_frames();
    int n;
    n = job_q.size() + ack_q.size() + skipped.size() + err_exp.size() + flush_q.size();
    for (int p = 0; p < NUM_PRIO; p++) begin
      n += data_exp[p].size() + ack_exp[p].size();
    end
    return n;
  endfunction

  task automatic drain(input string phase, input int limit);
    int waited;
    waited = 0;
    xoff_on_pct = 0;
    while ((pending_frames() != 0 || !idle || xoff != '0) && waited < limit) begin
      @(posedge i_clk);
      waited++;
    end
    repeat (20) @(posedge i_clk);
    for (int i = exp_reads.size() - 1; i >= 0; i--) begin
      if (exp_reads[i].may_skip && exp_reads[i].matched == 0) exp_reads.delete(i);
    end
    if (exp_reads.size() != 0) begin
      fail($sformatf("%s: %0d reads of job %0d never issued", phase, exp_reads[0].reads.size(),
                     exp_reads[0].job_id));
      exp_reads.delete();
    end
    if (pending_frames() != 0 || !idle) begin
      fail($sformatf("%s: not drained (%0d jobs, %0d frames expected, idle %0d)", phase, job_q.size(),
                     pending_frames(), idle));
      $display("  %0d skipped, %0d read errors expected, %0d ACK jobs", skipped.size(), err_exp.size(),
               ack_q.size());
      foreach (skipped[i]) $display("  skipped qp %0d psn %0d", skipped[i].qp, skipped[i].psn);
      for (int p = 0; p < NUM_PRIO; p++) begin
        if (ack_exp[p].size() > 0) $display("  priority %0d: %0d ACK frames outstanding", p, ack_exp[p].size());
        if (data_exp[p].size() > 0)
          $display("  priority %0d: %0d data frames outstanding, next qp %0d psn %0d", p, data_exp[p].size(),
                   data_exp[p][0].qp, data_exp[p][0].psn);
      end
    end
  endtask

  task automatic randomize_config();
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.src_mac = {$urandom, $urandom};
    cfg.src_ipv4 = $urandom;
    cfg.src_ipv6 = {$urandom, $urandom, $urandom, $urandom};
    cfg.udp_dport = 16'h4C54;
    cfg.vlan_id = 12'($urandom);
    cfg.dscp = 6'($urandom);
    for (int i = 0; i < NUM_ROUTE; i++) begin
      routes[i].mac = {$urandom, $urandom};
      routes[i].ip = {$urandom, $urandom, $urandom, $urandom};
    end
  endtask

  task automatic clear_model();
    for (int p = 0; p < NUM_PRIO; p++) begin
      data_exp[p].delete();
      ack_exp[p].delete();
    end
    skipped.delete();
    err_exp.delete();
    job_q.delete();
    job_id_q.delete();
    ack_q.delete();
    exp_reads.delete();
    flush_dropped.delete();
    flush_spans.delete();
    covered_exp.delete();
  endtask

  // A resend job of n packets from psn, on priority 6
  task automatic queue_resend(input tx_job_t proto, input logic [PSN_W-1:0] psn, input int n, input logic retx);
    tx_job_t jr;
    jr = proto;
    jr.prio = 3'd6;
    jr.mtu = MTU_1024;
    jr.probe = 1'b0;
    jr.retx = retx;
    jr.wr_first = 1'b1;
    jr.npkts = 8'(n);
    jr.msg_length = 32'(n * 1024);
    jr.bytes_left = jr.msg_length;
    jr.psn = psn;
    jr.local_addr = {8'h0, 28'($urandom), 12'h000};
    jr.remote_addr = {$urandom, $urandom};
    queue_job(jr, -1);
  endtask

  // The cumulative ACK as the retransmit manager hands it to the tracker, one cycle
  task automatic send_acked(input logic [QP_W-1:0] qp, input logic [PSN_W-1:0] acked_psn);
    @(posedge i_clk);
    acked_valid <= 1'b1;
    acked.qp <= qp;
    acked.acked_psn <= acked_psn;
    @(posedge i_clk);
    acked_valid <= 1'b0;
    covered_ack_cycle = cycle;
    for (int p = 0; p < NUM_PRIO; p++) begin
      for (int i = data_exp[p].size() - 1; i >= 0; i--) begin
        if (data_exp[p][i].qp == qp && data_exp[p][i].retx && psn_lt(data_exp[p][i].psn, acked_psn)) begin
          covered_exp.push_front(data_exp[p][i]);
          data_exp[p].delete(i);
        end
      end
    end
  endtask

  task automatic set_calm();
    lat_min = 0;
    lat_max = 0;
    r_gap_pct = 0;
    ar_stall_pct = 0;
    tready_pct = 100;
    xoff_on_pct = 0;
    loss_ready_pct = 100;
    job_gap_pct = 0;
  endtask

  task automatic set_stress();
    lat_min = 0;
    lat_max = LATENCY_1US;
    r_gap_pct = 20;
    ar_stall_pct = 20;
    tready_pct = 70;
    xoff_on_pct = 1;
    loss_ready_pct = 60;
    job_gap_pct = 30;
  endtask

  // Back-to-back frames of one MTU, IPv4, MAC always ready
  task automatic measure(input int latency, input mtu_e mtu_code, output real gbps, output real cycles_per_frame);
    tx_job_t proto;
    int frames_before;
    int mtu;
    set_calm();
    lat_min = latency;
    lat_max = latency;
    perf_frames = 0;
    perf_bytes = 0;
    mtu = 1024 << mtu_code;
    for (int w = 0; w < PERF_FRAMES / 16; w++) begin
      proto = base_job();
      proto.mtu = mtu_code;
      proto.ipv6 = 1'b0;
      proto.prio = 3'd1;
      proto.retx = 1'b0;
      proto.remote_addr = {$urandom, $urandom};
      queue_wr(16 * mtu, {8'h0, 28'($urandom), 12'h000}, -1, proto);
    end
    frames_before = frames_rx;
    drain("throughput", 200000);
    cycles_per_frame = real'(perf_last_cycle - perf_first_cycle) / real'(perf_frames - 1 - PERF_WARMUP);
    gbps = real'(perf_bytes) * 8.0 / (real'(perf_last_cycle - perf_first_cycle) * 1000.0 / 480.0);
    perf_frames = -1;
    if (frames_rx - frames_before != PERF_FRAMES) fail("throughput run lost frames");
  endtask

  // Directed cases first, then random traffic, a reset in the middle of it, and throughput
  initial begin
    real gbps_fast;
    real cpf_fast;
    real gbps_slow;
    real cpf_slow;
    real gbps_1k;
    real cpf_1k;
    tx_job_t j;

    errors = 0;
    reads_checked = 0;
    multi_packet_reads = 0;
    cycle = 0;
    xoff_force = '0;
    acked_valid = 1'b0;
    acked = '0;
    covered_ack_cycle = 0;
    covered_sent = 0;
    cnt_covered = 0;
    first_job_cycle = 0;
    perf_frames = -1;
    next_psn = PSN_W'($urandom);
    set_calm();
    randomize_config();
    i_rst_n = 1'b0;
    repeat (10) @(posedge i_clk);
    i_rst_n <= 1'b1;

    // Directed: zero-length WR, probe, unaligned write-with-immediate over three packets, IPv6
    j = base_job();
    j.mtu = MTU_1024;
    j.wr_opcode = WR_WRITE;
    queue_wr(0, 48'h1000, -1, j);
    random_probe();
    j = base_job();
    j.mtu = MTU_1024;
    j.ipv6 = 1'b0;
    j.wr_opcode = WR_WRITE_IMM;
    queue_wr(2500, 48'h12_3456_7FD3, -1, j);
    j.ipv6 = 1'b1;
    j.mtu = MTU_4096;
    queue_wr(4096 * 2 + 100, 48'h0_0000_0FC1, -1, j);
    random_ack();
    drain("directed", 50000);

    // Directed: one job of 10 packets at MTU 1,024 from a start 16 bytes into a beat,
    // four reads whose packets share their edge beats
    j = base_job();
    j.mtu = MTU_1024;
    j.probe = 1'b0;
    j.wr_first = 1'b1;
    j.npkts = 8'd10;
    j.msg_length = 32'd12000;
    j.bytes_left = j.msg_length;
    j.psn = next_psn;
    next_psn = psn_add(next_psn, PSN_W'(12));
    j.local_addr = 48'h0000_8000_0C10;
    j.remote_addr = {$urandom, $urandom};
    queue_job(j, -1);
    drain("directed", 50000);

    // Directed: a poisoned beat in the second 4 KB read of an 8-packet job sends
    // packets 0 to 4, reports one read error, and the rest of the read is taken
    j = base_job();
    j.mtu = MTU_1024;
    j.probe = 1'b0;
    j.retx = 1'b0;
    j.wr_first = 1'b1;
    j.npkts = 8'd8;
    j.msg_length = 32'(8 * 1024);
    j.bytes_left = j.msg_length;
    j.psn = next_psn;
    next_psn = psn_add(next_psn, PSN_W'(8));
    j.local_addr = POISON_BASE + 48'h0123_4000;
    j.remote_addr = {$urandom, $urandom};
    poison[j.local_addr + 48'(5 * 1024 + 64)] = 1'b1;
    queue_job(j, 5);
    drain("directed", 50000);
    $display("directed: %0d frames checked, %0d reads checked, %0d errors", frames_checked, reads_checked, errors);

    // Forced pause on one priority with more payload than staging holds
    xoff_force = 8'h08;
    for (int n = 0; n < 10; n++) begin
      j = base_job();
      j.prio = 3'd3;
      j.mtu = MTU_4096;
      queue_wr(2 * 4096, {8'h0, 28'($urandom), 12'h040}, -1, j);
    end
    repeat (6000) @(posedge i_clk);
    xoff_force = '0;
    drain("forced pause", 100000);

    // Header-only frames of a paused priority must not hold every frame slot
    xoff_force = 8'h20;
    for (int n = 0; n < 24; n++) begin
      random_probe();
      data_exp[job_q[$].prio].delete(data_exp[job_q[$].prio].size() - 1);
      job_q[$].prio = 3'd5;
      data_exp[5].push_back(data_frame(job_q[$], 0));
      data_exp[5][$].job_id = job_id_q[$];
    end
    for (int n = 0; n < 4; n++) begin
      j = base_job();
      j.prio = 3'd2;
      queue_wr(1000, {8'h0, 40'({$urandom, $urandom})}, -1, j);
    end
    repeat (3000) @(posedge i_clk);
    if (data_exp[2].size() != 0) fail("an unpaused priority waited behind paused header-only frames");
    xoff_force = '0;
    drain("forced pause", 100000);
    $display("forced pause: %0d frames checked, %0d local losses, %0d errors", frames_checked, losses_seen,
             errors);

    // Flush in the middle of a 64-packet job, longer than the commit cap, with
    // frames staged and the QP's next job waiting at the input, while another
    // QP keeps sending
    set_calm();
    tready_pct = 20;
    begin
      tx_job_t jf;
      logic [QP_W-1:0] qp_other;
      int staged;
      int other_before;
      int waited;
      logic waiting;
      jf = base_job();
      qp_other = jf.qp + QP_W'(1);
      for (int n = 0; n < 3; n++) begin
        j = base_job();
        j.qp = qp_other;
        j.prio = 3'd2;
        j.mtu = MTU_1024;
        queue_wr(2 * 1024 + 100, {8'h0, 40'({$urandom, $urandom})}, -1, j);
      end
      for (int n = 0; n < 2; n++) begin
        jf.prio = 3'd4;
        jf.mtu = MTU_1024;
        jf.probe = 1'b0;
        jf.retx = 1'b0;
        jf.wr_first = 1'b1;
        jf.npkts = (n == 0) ? 8'(FLUSH_JOB_PKTS) : 8'd3;
        jf.msg_length = (n == 0) ? FLUSH_JOB_PKTS * 1024 : 3 * 1024;
        jf.bytes_left = jf.msg_length;
        jf.psn = next_psn;
        next_psn = psn_add(next_psn, PSN_W'(jf.npkts));
        jf.local_addr = {8'h0, 28'($urandom), 12'h000};
        jf.remote_addr = {$urandom, $urandom};
        queue_job(jf, -1);
      end
      for (int n = 0; n < 3; n++) begin
        j = base_job();
        j.qp = qp_other;
        j.prio = 3'd2;
        j.mtu = MTU_1024;
        queue_wr(1024, {8'h0, 40'({$urandom, $urandom})}, -1, j);
      end
      watch_qp = jf.qp;
      watch_rx = 0;
      waited = 0;
      while (watch_rx < 2 && waited < 50000) begin
        @(posedge i_clk);
        waited++;
      end
      while (!(job_valid && job.qp == jf.qp && job.npkts == 8'd3) && waited < 50000) begin
        @(posedge i_clk);
        waited++;
      end
      if (waited >= 50000) fail($sformatf("flush: setup not reached (%0d frames of the QP sent)", watch_rx));
      staged = 0;
      for (int s = 0; s < tsh_tx_pkg::SLOTS; s++) begin
        if (u_dut.u_slots.complete_r[s] && !u_dut.u_slots.selected_r[s] && u_dut.u_slots.desc[s].qp == jf.qp) staged++;
      end
      waiting = job_valid && (job.qp == jf.qp);
      other_before = data_exp[2].size();
      flush_q.push_back(jf.qp);
      drain("flush", 100000);
      if (staged == 0) fail("flush: no frame of the QP was staged when the flush came");
      if (!waiting) fail("flush: no job of the QP waited at the input when the flush came");
      if (watch_rx >= FLUSH_JOB_PKTS + 3) fail("flush: every frame of the flushed QP was sent");
      if (other_before == 0) fail("flush: the other QP had no frame left to send");
      if (u_dut.u_slots.page_free_r != '1) fail("flush: staging pages not returned");
      if (u_dut.u_read.room_r != tsh_tx_pkg::COMMIT_W'(COMMIT_CAP_BYTES)) fail("flush: committed bytes not returned");
      if (u_dut.u_slots.used_r != '0) fail("flush: frame slots not returned");
      $display("flush: %0d of %0d frames of the flushed QP sent, %0d staged at the flush", watch_rx,
               FLUSH_JOB_PKTS + 3, staged);

      // The same QP after RESET and RTS sends normally
      jf.npkts = 8'd2;
      jf.msg_length = 2 * 1024;
      jf.bytes_left = jf.msg_length;
      jf.psn = next_psn;
      next_psn = psn_add(next_psn, PSN_W'(2));
      queue_job(jf, -1);
      drain("after flush", 50000);
    end

    // Resends covered by an ACK while they wait for payload: 12 resends with
    // 1 us of memory latency, then an ACK covering the first 8. A new-data job
    // of the same QP below the ACK is sent, and a resend job cut after the ACK
    // is dropped too. Another QP's resends are left alone.
    set_calm();
    lat_min = LATENCY_1US;
    lat_max = LATENCY_1US;
    begin
      tx_job_t proto;
      logic [PSN_W-1:0] psn0;
      int expect_dropped;
      proto = base_job();
      psn0 = next_psn;
      next_psn = psn_add(next_psn, PSN_W'(12));
      queue_resend(proto, psn0, 12, 1'b1);
      proto.qp = proto.qp + QP_W'(1);
      queue_resend(proto, psn0, 4, 1'b1);
      proto.qp = proto.qp - QP_W'(1);
      repeat (200) @(posedge i_clk);
      if (job_q.size() != 0) fail("covered resends: the jobs were not taken");
      send_acked(proto.qp, psn_add(psn0, PSN_W'(8)));
      expect_dropped = covered_exp.size();
      queue_resend(proto, psn0, 3, 1'b0);
      queue_resend(proto, psn_add(psn0, PSN_W'(2)), 2, 1'b1);
      for (int p = 0; p < NUM_PRIO; p++) begin
        for (int i = data_exp[p].size() - 1; i >= 0; i--) begin
          if (data_exp[p][i].qp == proto.qp && data_exp[p][i].retx
              && psn_lt(data_exp[p][i].psn, psn_add(psn0, PSN_W'(8)))) begin
            covered_exp.push_back(data_exp[p][i]);
            data_exp[p].delete(i);
            expect_dropped++;
          end
        end
      end
      drain("covered resends", 100000);
      if (expect_dropped != 10) fail($sformatf("covered resends: %0d frames covered, expected 10", expect_dropped));
      if (covered_sent != 0) fail($sformatf("covered resends: %0d covered frames were sent", covered_sent));
      if (cnt_covered != expect_dropped - covered_sent)
        fail($sformatf("covered resend counter %0d, %0d covered and %0d of them sent", cnt_covered,
                       expect_dropped, covered_sent));
      covered_exp.delete();
      $display("covered resends: %0d dropped before the wire, %0d sent", cnt_covered, covered_sent);
    end

    // A read error that completes while a flush of its QP waits is not reported,
    // and the QP sends again once the flush is taken
    set_calm();
    lat_min = LATENCY_1US;
    lat_max = LATENCY_1US;
    begin
      int errors_before;
      j = base_job();
      j.mtu = MTU_1024;
      j.probe = 1'b0;
      j.retx = 1'b0;
      j.wr_first = 1'b1;
      j.npkts = 8'd8;
      j.msg_length = 32'(8 * 1024);
      j.bytes_left = j.msg_length;
      j.psn = next_psn;
      next_psn = psn_add(next_psn, PSN_W'(8));
      j.local_addr = POISON_BASE + 48'h0456_8000;
      j.remote_addr = {$urandom, $urandom};
      poison[j.local_addr + 48'(5 * 1024 + 128)] = 1'b1;
      errors_before = read_errors_seen;
      queue_job(j, -1);
      while (job_q.size() != 0) @(posedge i_clk);
      flush_q.push_back(j.qp);
      drain("read error under flush", 50000);
      if (read_errors_seen != errors_before) fail("read error reported while its QP was being flushed");
      watch_qp = j.qp;
      watch_rx = 0;
      j.npkts = 8'd2;
      j.msg_length = 32'(2 * 1024);
      j.bytes_left = j.msg_length;
      j.psn = next_psn;
      next_psn = psn_add(next_psn, PSN_W'(2));
      j.local_addr = {8'h0, 28'($urandom), 12'h000};
      queue_job(j, -1);
      drain("after read error under flush", 50000);
      if (watch_rx != 2) fail($sformatf("QP sent %0d of 2 frames after its flush", watch_rx));
    end

    // A covered resend whose payload has a bad beat is dropped without a
    // report and counted with the other covered resends
    begin
      int errors_before;
      int covered_before;
      tx_job_t jr;
      jr = base_job();
      jr.prio = 3'd6;
      jr.mtu = MTU_1024;
      jr.probe = 1'b0;
      jr.retx = 1'b1;
      jr.wr_first = 1'b1;
      jr.npkts = 8'd4;
      jr.msg_length = 32'(4 * 1024);
      jr.bytes_left = jr.msg_length;
      jr.psn = next_psn;
      next_psn = psn_add(next_psn, PSN_W'(4));
      jr.local_addr = POISON_BASE + 48'h0789_0000;
      jr.remote_addr = {$urandom, $urandom};
      poison[jr.local_addr + 48'(1024 + 64)] = 1'b1;
      errors_before = read_errors_seen;
      covered_before = cnt_covered;
      covered_sent = 0;
      queue_job(jr, -1);
      while (job_q.size() != 0) @(posedge i_clk);
      send_acked(jr.qp, psn_add(jr.psn, PSN_W'(4)));
      drain("covered bad resend", 50000);
      if (read_errors_seen != errors_before) fail("read error reported for a covered resend");
      if (covered_sent != 0) fail($sformatf("%0d frames of a covered resend were sent", covered_sent));
      if (cnt_covered - covered_before != 4)
        fail($sformatf("covered resend counter rose by %0d for 4 covered packets, one of them bad",
                       cnt_covered - covered_before));
      covered_exp.delete();
    end

    // A resend whose payload read fails reports its PSN and kills nothing:
    // the packets after it and the QP's next job are still sent
    begin
      int errors_before;
      tx_job_t jr;
      frame_t f;
      jr = base_job();
      jr.prio = 3'd5;
      jr.mtu = MTU_1024;
      jr.probe = 1'b0;
      jr.retx = 1'b1;
      jr.wr_first = 1'b1;
      jr.npkts = 8'd4;
      jr.msg_length = 32'(4 * 1024);
      jr.bytes_left = jr.msg_length;
      jr.psn = next_psn;
      next_psn = psn_add(next_psn, PSN_W'(4));
      jr.local_addr = POISON_BASE + 48'h0790_0000;
      jr.remote_addr = {$urandom, $urandom};
      poison[jr.local_addr + 48'(1024 + 64)] = 1'b1;
      errors_before = read_errors_seen;
      for (int k = 0; k < 4; k++) begin
        if (k != 1) begin
          f = data_frame(jr, k);
          f.job_id = job_seq;
          data_exp[jr.prio].push_back(f);
        end
      end
      resend_err_exp.push_back(psn_add(jr.psn, PSN_W'(1)));
      job_q.push_back(jr);
      job_id_q.push_back(job_seq);
      job_seq++;
      watch_qp = jr.qp;
      watch_rx = 0;
      jr.retx = 1'b0;
      jr.psn = next_psn;
      next_psn = psn_add(next_psn, PSN_W'(4));
      jr.local_addr = {8'h0, 28'($urandom), 12'h000};
      queue_job(jr, -1);
      drain("bad resend", 50000);
      if (read_errors_seen != errors_before + 1)
        fail($sformatf("%0d read errors for one bad resend packet", read_errors_seen - errors_before));
      if (resend_err_exp.size() != 0) fail("the bad resend packet was not reported");
      if (watch_rx != 7) fail($sformatf("QP sent %0d of 7 frames around a bad resend", watch_rx));
    end

    // Random traffic with every kind of backpressure and pauses
    set_stress();
    for (int n = 0; n < RANDOM_JOBS; n++) begin
      case ($urandom_range(0, 9))
        0: random_probe();
        1, 2: random_ack();
        default: random_wr(4);
      endcase
      while (job_q.size() > 8) @(posedge i_clk);
    end
    drain("random", 400000);
    $display("random: %0d frames checked (%0d data, %0d ACK/NAK), %0d local losses, %0d read errors, %0d errors",
             frames_checked, data_frames_checked, ack_frames_checked, losses_seen, read_errors_seen, errors);

    // Staging pressure: long pauses on most priorities with slow memory
    set_stress();
    xoff_on_pct = 5;
    tready_pct = 90;
    for (int n = 0; n < RANDOM_JOBS / 2; n++) begin
      random_wr(0);
      while (job_q.size() > 8) @(posedge i_clk);
    end
    drain("pause", 400000);
    $display("pause: %0d frames checked, %0d local losses, %0d errors", frames_checked, losses_seen, errors);

    // Reset in mid-traffic, then an access in the first cycle after it
    set_stress();
    for (int n = 0; n < RESET_JOBS; n++) begin
      if ($urandom_range(0, 4) == 0) random_ack();
      else random_wr(4);
    end
    repeat (3000) @(posedge i_clk);
    i_rst_n <= 1'b0;
    @(posedge i_clk);
    clear_model();
    poison.delete();
    repeat (5) @(posedge i_clk);

    // A local loss counted just before the reset can have its report still in the
    // builder's two-entry loss queue, which the reset empties
    if (cnt_loss - losses_seen - losses_reset < 0 || cnt_loss - losses_seen - losses_reset > 2)
      fail($sformatf("local loss counter %0d against %0d reports at the reset", cnt_loss, losses_seen));
    losses_reset = cnt_loss - losses_seen;
    resets_done++;
    for (int n = 0; n < RESET_JOBS; n++) begin
      if ($urandom_range(0, 4) == 0) random_ack();
      else random_wr(4);
    end
    job_gap_pct = 0;
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    release_cycle = cycle;
    first_job_cycle = -1;
    repeat (2) @(posedge i_clk);
    job_gap_pct = 30;
    drain("after reset", 400000);
    if (first_job_cycle != release_cycle + 1)
      fail($sformatf("first job after reset taken at cycle %0d, reset ended at %0d", first_job_cycle, release_cycle));
    $display("after reset: %0d frames checked, %0d errors", frames_checked, errors);

    // Counters against what was seen, before the throughput runs
    if (cnt_ack != acks_rx || cnt_nak != naks_rx)
      fail($sformatf("ACK/NAK counters %0d/%0d, frames %0d/%0d", cnt_ack, cnt_nak, acks_rx, naks_rx));
    if (cnt_loss != losses_seen + losses_reset)
      fail($sformatf("local loss counter %0d, reports %0d and %0d forgotten at the reset", cnt_loss, losses_seen,
                     losses_reset));

    // Throughput
    measure(0, MTU_4096, gbps_fast, cpf_fast);
    measure(LATENCY_1US, MTU_4096, gbps_slow, cpf_slow);
    measure(LATENCY_1US, MTU_1024, gbps_1k, cpf_1k);
    $display("throughput, IPv4, MAC always ready:");
    $display("  4,096-byte payload, memory latency 0:    %0.1f cycles a frame, %0.1f Gb/s of frame bytes", cpf_fast,
             gbps_fast);
    $display("  4,096-byte payload, memory latency 1 us: %0.1f cycles a frame, %0.1f Gb/s of frame bytes", cpf_slow,
             gbps_slow);
    $display("  1,024-byte payload, memory latency 1 us: %0.1f cycles a frame, %0.1f Gb/s of frame bytes", cpf_1k,
             gbps_1k);
    if (cpf_fast > real'(LINE_CYCLES_4K)) fail("engine slower than the line with no memory latency");
    if (cpf_slow > real'(LINE_CYCLES_4K)) fail("engine slower than the line with 1 us memory latency");
    if (cpf_1k > real'(LINE_CYCLES_1K)) fail("engine slower than the line at MTU 1,024 with 1 us memory latency");

    if (cnt_retx != retx_rx) fail($sformatf("retransmit counter %0d, frames seen %0d", cnt_retx, retx_rx));
    if (cnt_frames != frames_rx) fail($sformatf("frame counter %0d, frames seen %0d", cnt_frames, frames_rx));
    if (losses_seen == 0) fail("no local loss was provoked");
    if (read_errors_seen == 0) fail("no read error was provoked");
    if (multi_packet_reads == 0) fail("no read covered more than one 1 KB packet");
    $display("checked %0d frames and %0d reads in %0d cycles, %0d local losses, %0d read errors, %0d resets, latest start after XOFF %0d",
             frames_checked, reads_checked, cycle, losses_seen, read_errors_seen, resets_done, max_xoff_start_age);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
