// Base class for scoreboards: every hook is empty until overridden
virtual class tb_observer;
  virtual function void mem_write_data(int engine, tb_mem_write write);
  endfunction

  virtual function void mem_write_resp(int engine, tb_mem_write write);
  endfunction

  virtual function void mem_read(int engine, tb_mem_read read);
  endfunction

  virtual function void cqe_write(int engine, int cq, int index, tb_cqe cqe, tb_mem_write write);
  endfunction

  virtual function void msi_write(int engine, int cq, bit [31:0] value, tb_mem_write write);
  endfunction

  virtual function void frame(int engine, int dir, tb_frame captured);
  endfunction

  virtual function void wr_posted(int engine, int qp, int index, tb_wqe wqe);
  endfunction

  virtual function void doorbell(int engine, int qp, int producer_index, bit [1:0] resp);
  endfunction

  virtual function void recv_posted(int engine, int qp, int count, bit [1:0] resp);
  endfunction

  virtual function void qp_modified(int engine, int qp, int state, tb_qp_cfg cfg, int result);
  endfunction

  virtual function void mr_set(int engine, int index, bit [47:0] base, bit [31:0] length,
                               bit [23:0] tag, bit write_enable, bit valid);
  endfunction

  virtual function void cq_set(int engine, int cq, bit [47:0] base, int log2_size);
  endfunction

  virtual function void cq_consumed(int engine, int cq, int consumer_index);
  endfunction

  virtual function void reset(int engine);
  endfunction
endclass
