// Work queue entry as firmware writes it
class tb_wqe;
  bit [7:0] opcode;
  bit [31:0] imm;
  bit [63:0] local_addr;
  bit [63:0] remote_addr;
  bit [31:0] rkey;
  bit [31:0] length;

  function void to_bytes(ref byte unsigned bytes[$]);
    bytes.delete();
    for (int i = 0; i < WQE_BYTES; i++) begin
      bytes.push_back(8'h00);
    end
    bytes[0] = opcode;
    for (int i = 0; i < 4; i++) begin
      bytes[4+i] = imm[i*8+:8];
      bytes[24+i] = rkey[i*8+:8];
      bytes[28+i] = length[i*8+:8];
    end
    for (int i = 0; i < 8; i++) begin
      bytes[8+i] = local_addr[i*8+:8];
      bytes[16+i] = remote_addr[i*8+:8];
    end
  endfunction
endclass
