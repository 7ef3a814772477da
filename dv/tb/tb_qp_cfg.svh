// Staging register contents for one qp_modify from RESET
class tb_qp_cfg;
  int mtu_code = MTU_4096;
  bit gbn;
  bit ipv6;
  int prio;
  int retry_limit = 3;
  int num_paths = 1;
  int sq_log2 = 8;
  int send_cq;
  int recv_cq = 1;
  int dest_qp;
  int rto_us = 40;
  bit [47:0] sq_base;
  bit [15:0] sport[4];
  int route[4];
  bit [23:0] sq_psn;
  bit [23:0] rq_psn;
  bit [15:0] rate = 16'hFFFF;

  function int mtu_bytes();
    return 1024 << mtu_code;
  endfunction

  function bit [31:0] cfg0();
    return 32'(mtu_code & 3) | (32'(gbn) << 2) | (32'(ipv6) << 3) | (32'(prio & 7) << 4) |
           (32'(retry_limit & 7) << 7) | (32'((num_paths - 1) & 3) << 10) |
           (32'(sq_log2 & 15) << 12) | (32'(send_cq & 15) << 16) | (32'(recv_cq & 15) << 20);
  endfunction

  function bit [31:0] cfg1();
    return 32'(dest_qp & 16'hFFFF) | (32'(rto_us & 12'hFFF) << 16);
  endfunction

  function bit [31:0] path_word(int index);
    return 32'(sport[index]) | (32'(route[index] & 15) << 16);
  endfunction
endclass
