// Firmware of one engine: register accesses over AXI4-Lite and the calls built on them
class tb_fw;
  int engine;
  virtual tb_axil_if vif;
  tb_memory mem;
  semaphore port_lock;

  // Cycles from driving an address to its handshake, of the last access
  int last_address_wait;

  // Firmware's view of each QP's send ring
  bit [47:0] sq_base[int];
  int sq_log2[int];
  bit [15:0] sq_written[int];
  bit [15:0] sq_rung[int];

  // Firmware's view of each CQ
  bit [47:0] cq_base[NUM_CQ];
  int cq_log2[NUM_CQ];
  bit [15:0] cq_ci[NUM_CQ];
  bit cq_phase[NUM_CQ];

  function new(int engine_index, virtual tb_axil_if axil_vif, tb_memory memory);
    engine = engine_index;
    vif = axil_vif;
    mem = memory;
    port_lock = new(1);
  endfunction

  // Firmware state after the engine was reset
  function void forget();
    sq_base.delete();
    sq_log2.delete();
    sq_written.delete();
    sq_rung.delete();
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      tb_hooks::cq_valid[engine][cq] = 0;
    end
  endfunction

  // Pins are driven and sampled on the falling edge, away from the rising edge at which the
  // engine samples them, so no simulator's ordering of same-edge processes can matter.
  task reg_write(bit [19:0] addr, bit [31:0] data, output bit [1:0] resp, input bit [3:0] strobes = 4'hF);
    bit address_done = 0;
    bit data_done = 0;
    bit address_taken;
    bit data_taken;
    bit response_taken;
    port_lock.get(1);
    @(negedge vif.clk);
    vif.awvalid = 1'b1;
    vif.awaddr = addr;
    vif.wvalid = 1'b1;
    vif.wdata = data;
    vif.wstrb = strobes;
    vif.bready = 1'b1;
    last_address_wait = 0;
    while (!(address_done && data_done)) begin
      #1;
      address_taken = !address_done && vif.awready;
      data_taken = !data_done && vif.wready;
      @(posedge vif.clk);
      if (!address_done) begin
        last_address_wait++;
      end
      @(negedge vif.clk);
      if (address_taken) begin
        address_done = 1;
        vif.awvalid = 1'b0;
      end
      if (data_taken) begin
        data_done = 1;
        vif.wvalid = 1'b0;
      end
    end
    do begin
      #1;
      response_taken = vif.bvalid;
      resp = vif.bresp;
      @(posedge vif.clk);
      @(negedge vif.clk);
    end while (!response_taken);
    vif.bready = 1'b0;
    port_lock.put(1);
  endtask

  task reg_read(bit [19:0] addr, output bit [31:0] data, output bit [1:0] resp);
    bit taken;
    port_lock.get(1);
    @(negedge vif.clk);
    vif.arvalid = 1'b1;
    vif.araddr = addr;
    vif.rready = 1'b1;
    last_address_wait = 0;
    do begin
      #1;
      taken = vif.arready;
      @(posedge vif.clk);
      last_address_wait++;
      @(negedge vif.clk);
    end while (!taken);
    vif.arvalid = 1'b0;
    do begin
      #1;
      taken = vif.rvalid;
      data = vif.rdata;
      resp = vif.rresp;
      @(posedge vif.clk);
      @(negedge vif.clk);
    end while (!taken);
    vif.rready = 1'b0;
    port_lock.put(1);
  endtask

  // Write that firmware expects to be taken
  task write_ok(bit [19:0] addr, bit [31:0] data);
    bit [1:0] resp;
    reg_write(addr, data, resp);
    if (resp != RESP_OKAY) begin
      tb_hooks::error($sformatf("engine %0d: write of 0x%08h to 0x%05h answered %0d", engine, data,
                                addr, resp));
    end
  endtask

  task read_ok(bit [19:0] addr, output bit [31:0] data);
    bit [1:0] resp;
    reg_read(addr, data, resp);
    if (resp != RESP_OKAY) begin
      tb_hooks::error($sformatf("engine %0d: read of 0x%05h answered %0d", engine, addr, resp));
    end
  endtask

  bit [31:0] last_status;

  task wait_status(bit [31:0] mask, bit [31:0] value, int timeout_cycles, output bit reached);
    bit [31:0] status;
    longint start = vif.cycle;
    reached = 0;
    while (vif.cycle - start < timeout_cycles) begin
      read_ok(REG_STATUS, status);
      last_status = status;
      if ((status & mask) == value) begin
        reached = 1;
        return;
      end
      repeat (16) @(posedge vif.clk);
    end
  endtask

  task wait_clear_done();
    bit reached;
    wait_status(STATUS_CLEAR_DONE, STATUS_CLEAR_DONE, 20_000, reached);
    if (!reached) begin
      tb_hooks::error($sformatf("engine %0d: context store clear never reported done (STATUS 0x%08h)",
                                engine, last_status));
    end
  endtask

  task wait_idle(int timeout_cycles, output bit idle);
    wait_status(STATUS_IDLE, STATUS_IDLE, timeout_cycles, idle);
  endtask

  task port_setup(bit [47:0] mac, bit [31:0] ipv4, bit [127:0] ipv6, bit pace_200g);
    write_ok(REG_SRC_MAC_LO, mac[31:0]);
    write_ok(REG_SRC_MAC_HI, {16'h0, mac[47:32]});
    write_ok(REG_SRC_IPV4, ipv4);
    for (int word = 0; word < 4; word++) begin
      write_ok(REG_SRC_IPV6 + 20'(4 * word), ipv6[127-32*word-:32]);
    end
    write_ok(REG_CTRL, CTRL_ENABLE | (pace_200g ? CTRL_PACE_200G : 0));
  endtask

  // An IPv4 address goes in word 3; an IPv6 one fills all four words
  task route_setup(int entry, bit [47:0] mac, bit [127:0] ip);
    bit [19:0] base = REG_ROUTE + 20'(32 * entry);
    write_ok(base, mac[31:0]);
    write_ok(base + 4, {16'h0, mac[47:32]});
    for (int word = 0; word < 4; word++) begin
      write_ok(base + 8 + 20'(4 * word), ip[127-32*word-:32]);
    end
  endtask

  // Clears the ring in memory first, so old entries cannot pass for new ones
  task cq_setup(int cq, bit [47:0] base, int log2_size, bit [47:0] msi, bit arm);
    bit [19:0] regs = REG_CQ + 20'(32 * cq);
    mem.fill(base, CQE_BYTES << log2_size, 8'h00);
    cq_base[cq] = base;
    cq_log2[cq] = log2_size;
    cq_ci[cq] = 0;
    cq_phase[cq] = 1;
    tb_hooks::cq_valid[engine][cq] = 1;
    tb_hooks::cq_base[engine][cq] = base;
    tb_hooks::cq_log2[engine][cq] = log2_size;
    tb_hooks::msi_addr[engine][cq] = msi;
    write_ok(regs + CQ_BASE_LO, base[31:0]);
    write_ok(regs + CQ_BASE_HI, {16'h0, base[47:32]});
    write_ok(regs + CQ_MSI_ADDR_LO, msi[31:0]);
    write_ok(regs + CQ_MSI_ADDR_HI, {16'h0, msi[47:32]});
    write_ok(regs + CQ_SIZE, CQ_SIZE_VALID | 32'(log2_size));
    if (arm) begin
      write_ok(regs + CQ_ARM, 32'h1);
    end
    foreach (tb_hooks::observers[i]) begin
      tb_hooks::observers[i].cq_set(engine, cq, base, log2_size);
    end
  endtask

  task cq_arm(int cq);
    write_ok(REG_CQ + 20'(32 * cq) + CQ_ARM, 32'h1);
  endtask

  task mr_setup(int index, bit [47:0] base, bit [31:0] length, bit [23:0] tag, bit write_enable,
                bit valid = 1);
    bit [19:0] regs = REG_MR + 20'(16 * index);
    write_ok(regs + MR_KEY, 32'h0);
    write_ok(regs + MR_BASE_LO, base[31:0]);
    write_ok(regs + MR_BASE_HI, {16'h0, base[47:32]});
    write_ok(regs + MR_LENGTH, length);
    write_ok(regs + MR_KEY, {valid, write_enable, 6'h0, tag});
    foreach (tb_hooks::observers[i]) begin
      tb_hooks::observers[i].mr_set(engine, index, base, length, tag, write_enable, valid);
    end
  endtask

  // Staging registers are written only for a move out of RESET (cfg not null)
  task qp_modify(int qp, int state, tb_qp_cfg cfg, output int result);
    bit [31:0] status;
    int polls = 0;
    if (cfg != null) begin
      write_ok(REG_QP_CFG0, cfg.cfg0());
      write_ok(REG_QP_CFG1, cfg.cfg1());
      write_ok(REG_QP_CFG2, 32'(cfg.sq_base[43:12]));
      write_ok(REG_QP_CFG3, 32'(cfg.sq_base[47:44]));
      for (int path = 0; path < 4; path++) begin
        write_ok(REG_QP_CFG4 + 20'(4 * path), cfg.path_word(path));
      end
      write_ok(REG_QP_SQ_PSN, 32'(cfg.sq_psn));
      write_ok(REG_QP_RQ_PSN, 32'(cfg.rq_psn));
      write_ok(REG_QP_RATE, 32'(cfg.rate));
    end
    write_ok(REG_QP_CMD, 32'h8000_0000 | (32'(state & 7) << 16) | 32'(qp & 10'h3FF));
    do begin
      read_ok(REG_QP_CMD_STATUS, status);
      polls++;
    end while (status[0] && polls < 10_000);
    if (status[0]) begin
      tb_hooks::error($sformatf("engine %0d: qp_modify of QP %0d still busy", engine, qp));
    end
    result = int'(status[7:4]);
    if (cfg != null && result == MOD_OK) begin
      sq_base[qp] = cfg.sq_base;
      sq_log2[qp] = cfg.sq_log2;
      sq_written[qp] = 0;
      sq_rung[qp] = 0;
    end
    foreach (tb_hooks::observers[i]) begin
      tb_hooks::observers[i].qp_modified(engine, qp, state, cfg, result);
    end
  endtask

  // Writes one WQE at the ring's next slot; the doorbell is separate
  function void write_wqe(int qp, tb_wqe wqe);
    byte unsigned bytes[$];
    bit [47:0] slot;
    if (!sq_base.exists(qp)) begin
      tb_hooks::error($sformatf("engine %0d: WR posted on unconfigured QP %0d", engine, qp));
      return;
    end
    slot = sq_base[qp] + 48'(WQE_BYTES) * 48'(sq_written[qp] & ((16'h1 << sq_log2[qp]) - 1));
    wqe.to_bytes(bytes);
    mem.write_bytes(slot, bytes);
    foreach (tb_hooks::observers[i]) begin
      tb_hooks::observers[i].wr_posted(engine, qp, int'(sq_written[qp]), wqe);
    end
    sq_written[qp]++;
  endfunction

  // Rings the doorbell with every WQE written so far; a refused one can be rung again later
  task doorbell(int qp, output bit [1:0] resp);
    reg_write(REG_SQ_DOORBELL + 20'(4 * qp), 32'(sq_written[qp]), resp);
    if (resp == RESP_OKAY) begin
      sq_rung[qp] = sq_written[qp];
    end
    foreach (tb_hooks::observers[i]) begin
      tb_hooks::observers[i].doorbell(engine, qp, int'(sq_written[qp]), resp);
    end
  endtask

  task post_wrs(int qp, tb_wqe wqes[$], output bit [1:0] resp);
    foreach (wqes[i]) begin
      write_wqe(qp, wqes[i]);
    end
    doorbell(qp, resp);
  endtask

  task post_write(int qp, bit [47:0] local_addr, bit [47:0] remote_addr, bit [31:0] rkey,
                  bit [31:0] length, output bit [1:0] resp);
    tb_wqe wqe = new();
    tb_wqe wqes[$];
    wqe.opcode = WR_WRITE;
    wqe.local_addr = 64'(local_addr);
    wqe.remote_addr = 64'(remote_addr);
    wqe.rkey = rkey;
    wqe.length = length;
    wqes.push_back(wqe);
    post_wrs(qp, wqes, resp);
  endtask

  task post_write_imm(int qp, bit [47:0] local_addr, bit [47:0] remote_addr, bit [31:0] rkey,
                      bit [31:0] length, bit [31:0] imm, output bit [1:0] resp);
    tb_wqe wqe = new();
    tb_wqe wqes[$];
    wqe.opcode = WR_WRITE_IMM;
    wqe.imm = imm;
    wqe.local_addr = 64'(local_addr);
    wqe.remote_addr = 64'(remote_addr);
    wqe.rkey = rkey;
    wqe.length = length;
    wqes.push_back(wqe);
    post_wrs(qp, wqes, resp);
  endtask

  task post_recv(int qp, int count, output bit [1:0] resp);
    reg_write(REG_RQ_DOORBELL + 20'(4 * qp), 32'(count & 12'hFFF), resp);
    foreach (tb_hooks::observers[i]) begin
      tb_hooks::observers[i].recv_posted(engine, qp, count, resp);
    end
  endtask

  // Takes every new entry by its phase bit, then returns the space with one CI write
  task cq_poll(int cq, output tb_cqe cqes[$]);
    byte unsigned bytes[$];
    bit [47:0] entry;
    int size = 1 << cq_log2[cq];
    cqes.delete();
    forever begin
      entry = cq_base[cq] + 48'(CQE_BYTES) * 48'(cq_ci[cq] & 16'(size - 1));
      mem.read_bytes(entry, CQE_BYTES, bytes);
      if (bytes[31][0] != cq_phase[cq]) begin
        break;
      end
      begin
        tb_cqe cqe = new();
        cqe.from_bytes(bytes);
        cqe.cq = cq;
        cqe.index = int'(cq_ci[cq]);
        cqes.push_back(cqe);
      end
      cq_ci[cq]++;
      if ((cq_ci[cq] & 16'(size - 1)) == 0) begin
        cq_phase[cq] = !cq_phase[cq];
      end
    end
    if (cqes.size() > 0) begin
      write_ok(REG_CQ + 20'(32 * cq) + CQ_CI, 32'(cq_ci[cq]));
      foreach (tb_hooks::observers[i]) begin
        tb_hooks::observers[i].cq_consumed(engine, cq, int'(cq_ci[cq]));
      end
    end
  endtask

  task counter_read(int index, output bit [31:0] value);
    read_ok(REG_COUNTER + 20'(4 * index), value);
  endtask
endclass
