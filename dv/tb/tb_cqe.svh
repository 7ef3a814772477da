// Completion queue entry as firmware reads it
class tb_cqe;
  bit [31:0] imm;
  bit [31:0] byte_len;
  bit [15:0] sq_index;
  bit [15:0] qp;
  bit [7:0] opcode;
  bit [7:0] status;
  bit [31:0] psn;
  bit phase;
  bit reserved_clear;
  int cq;
  int index;

  function void from_bytes(byte unsigned bytes[$]);
    imm = {bytes[3], bytes[2], bytes[1], bytes[0]};
    byte_len = {bytes[7], bytes[6], bytes[5], bytes[4]};
    sq_index = {bytes[9], bytes[8]};
    qp = {bytes[11], bytes[10]};
    opcode = bytes[12];
    status = bytes[13];
    psn = {bytes[19], bytes[18], bytes[17], bytes[16]};
    phase = bytes[31][0];
    reserved_clear = bytes[14] == 0 && bytes[15] == 0 && bytes[31][7:1] == 0;
    for (int i = 20; i <= 30; i++) begin
      if (bytes[i] != 0) begin
        reserved_clear = 0;
      end
    end
  endfunction

  function string describe();
    return $sformatf("cq %0d entry %0d: qp %0d opcode %0d status %0d imm 0x%08h len %0d sq_index %0d psn %0d",
                     cq, index, qp, opcode, status, imm, byte_len, sq_index, psn);
  endfunction
endclass
