// Check counting and scoreboard callbacks shared by every model
class tb_hooks;
  static tb_observer observers[$];
  static int errors;
  static int checks;

  // CQ rings and MSI addresses that firmware set up, per engine
  static bit cq_valid[2][NUM_CQ];
  static bit [47:0] cq_base[2][NUM_CQ];
  static int cq_log2[2][NUM_CQ];
  static bit [47:0] msi_addr[2][NUM_CQ];

  static function void add_observer(tb_observer observer);
    observers.push_back(observer);
  endfunction

  static function void error(string message);
    errors++;
    $error("%s", message);
  endfunction

  static function void check(bit condition, string message);
    checks++;
    if (!condition) begin
      error(message);
    end
  endfunction

  static function void mem_write_data(int engine, tb_mem_write write);
    foreach (observers[i]) begin
      observers[i].mem_write_data(engine, write);
    end
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      if (cq_valid[engine][cq]) begin
        find_cqes(engine, cq, write);
      end
    end
  endfunction

  // A burst aimed at a CQ ring or an MSI word, by the addresses firmware gave
  static function bit completion_target(int engine, tb_mem_write write);
    for (int cq = 0; cq < NUM_CQ; cq++) begin
      if (cq_valid[engine][cq]) begin
        bit [47:0] base = cq_base[engine][cq];
        bit [47:0] ring_end = base + (48'(CQE_BYTES) << cq_log2[engine][cq]) - 1;
        if (write.overlaps(base, ring_end) || write.overlaps(msi_addr[engine][cq], msi_addr[engine][cq] + 3)) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // A CQE lands as one beat with 32 strobes; an MSI as one 32-bit word
  static function void find_cqes(int engine, int cq, tb_mem_write write);
    bit [47:0] base = cq_base[engine][cq];
    bit [47:0] ring_end = base + (48'(CQE_BYTES) << cq_log2[engine][cq]) - 1;
    byte unsigned value;
    bit [31:0] msi_value;

    if (write.overlaps(base, ring_end)) begin
      for (bit [47:0] address = base; address <= ring_end; address += CQE_BYTES) begin
        if (write.byte_at(address, value)) begin
          byte unsigned bytes[$];
          tb_cqe cqe = new();
          for (int i = 0; i < CQE_BYTES; i++) begin
            void'(write.byte_at(address + 48'(i), value));
            bytes.push_back(value);
          end
          cqe.from_bytes(bytes);
          cqe.cq = cq;
          cqe.index = int'((address - base) / CQE_BYTES);
          foreach (observers[i]) begin
            observers[i].cqe_write(engine, cq, cqe.index, cqe, write);
          end
        end
      end
    end
    if (write.byte_at(msi_addr[engine][cq], value)) begin
      for (int i = 0; i < 4; i++) begin
        void'(write.byte_at(msi_addr[engine][cq] + 48'(i), value));
        msi_value[i*8+:8] = value;
      end
      foreach (observers[i]) begin
        observers[i].msi_write(engine, cq, msi_value, write);
      end
    end
  endfunction

  static function void mem_write_resp(int engine, tb_mem_write write);
    foreach (observers[i]) begin
      observers[i].mem_write_resp(engine, write);
    end
  endfunction

  static function void mem_read(int engine, tb_mem_read read);
    foreach (observers[i]) begin
      observers[i].mem_read(engine, read);
    end
  endfunction

  static function void frame(int engine, int dir, tb_frame captured);
    foreach (observers[i]) begin
      observers[i].frame(engine, dir, captured);
    end
  endfunction
endclass
